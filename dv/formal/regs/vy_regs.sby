# vy_regs: AXI4-Lite response order, read ordering against a shadow register, handshakes
# and counters. The prove task leaves the commit engine unconstrained, the progress
# task limits its runs on the table port to three cycles and adds the response bounds.
# Both tasks are full proofs by k-induction at depth 8.
[tasks]
prove
progress

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
prove: read_slang -DFORMAL --top vy_regs_fv -G BusyMax=0 -F rtl/vy_nbldpc.f vy_regs_fv.sv
progress: read_slang -DFORMAL --top vy_regs_fv -G BusyMax=3 -F rtl/vy_nbldpc.f vy_regs_fv.sv
prep -top vy_regs_fv

[files]
rtl ../../../rtl
vy_regs_fv.sv
