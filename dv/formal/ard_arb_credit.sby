# Proof of ard_arb_credit (dv/formal/ard_arb_credit_props.sv) at the depths of the design: the
# forward wait slots (8) and the write-queue entries of server-ddr5 (32) and server-rdimm (64).
[tasks]
d8
d32
d64

[options]
mode prove

[engines]
abc pdr

[script]
d8: read_slang --top ard_arb_credit_fv -G DEPTH=8 -f rtl/ard_rtl.f -f dv/formal/files.f dv/formal/ard_arb_credit_fv.sv
d32: read_slang --top ard_arb_credit_fv -G DEPTH=32 -f rtl/ard_rtl.f -f dv/formal/files.f dv/formal/ard_arb_credit_fv.sv
d64: read_slang --top ard_arb_credit_fv -G DEPTH=64 -f rtl/ard_rtl.f -f dv/formal/files.f dv/formal/ard_arb_credit_fv.sv
prep -top ard_arb_credit_fv

[files]
rtl ../../rtl
dv/formal ../../dv/formal
