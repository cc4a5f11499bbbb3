# Proof of the read-return credits of ard_sched (dv/formal/ard_sched_props.sv) at one rank and
# 4-, 8- and 16-entry queues (8: the automotive-x8 queues), by k-induction on the lemma of
# ard_sched_fv.sv.
[tasks]
q4
q8
q16

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
q4: read_slang --top ard_sched_fv -G QDEPTH=4 -f rtl/ard_rtl.f -f dv/formal/files.f dv/formal/ard_sched_fv.sv
q8: read_slang --top ard_sched_fv -G QDEPTH=8 -f rtl/ard_rtl.f -f dv/formal/files.f dv/formal/ard_sched_fv.sv
q16: read_slang --top ard_sched_fv -G QDEPTH=16 -f rtl/ard_rtl.f -f dv/formal/files.f dv/formal/ard_sched_fv.sv
prep -top ard_sched_fv

[files]
rtl ../../rtl
dv/formal ../../dv/formal
