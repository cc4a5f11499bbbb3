# Proof of ard_port_freelist (dv/formal/ard_port_freelist_props.sv) and of its FIFO: at N = 4 by
# abc pdr; at N = 8 (the automotive-x8 reorder slots and transactions) by k-induction on the
# lemmas of dv/formal/ard_port_freelist_fv.sv (pdr took 10 minutes at N = 6; the induction
# step at the server-rdimm N = 64 did not finish in 10 minutes).
[tasks]
n4
n8

[options]
mode prove
n8: depth 3

[engines]
n4: abc pdr
n8: smtbmc yices

[script]
n4: read_slang --top ard_port_freelist_fv -G N=4 -G IDX_W=2 -f rtl/ard_rtl.f -f dv/formal/files.f dv/formal/ard_port_freelist_fv.sv
n8: read_slang --top ard_port_freelist_fv -G N=8 -G IDX_W=3 -f rtl/ard_rtl.f -f dv/formal/files.f dv/formal/ard_port_freelist_fv.sv

prep -top ard_port_freelist_fv

[files]
rtl ../../rtl
dv/formal ../../dv/formal
