# vy_track_pipe at four blocks: no lost update with forwarding, the slot order, the
# sweep and the write addresses. Full proof by k-induction at depth 10.
[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
# read_slang defines SYNTHESIS by default, which would drop the checks
read_slang -DFORMAL -U SYNTHESIS -I . vy_track_pkg.sv vy_ram_1r1w.sv vy_track_pipe.sv vy_track_pipe_harness.sv --top vy_track_pipe_harness
prep -top vy_track_pipe_harness

[files]
../../../rtl/track/vy_track_pkg.sv
../../../rtl/common/vy_assert.svh
../../../rtl/common/vy_ram_1r1w.sv
../../../rtl/track/vy_track_pipe.sv
vy_track_pipe_harness.sv
