# Job queue of vy_rrc at four tags: a full proof by k-induction and a cover run.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 12
cover: mode cover
cover: depth 30
# The solver takes five minutes to dump every signal of the cover traces, so Yosys
# replays them from the witness files instead
vcd_sim on

[engines]
smtbmc bitwuzla

[script]
# read_slang defines SYNTHESIS by default, which would drop the checks
read_slang -DFORMAL -U SYNTHESIS -I . vy_pkg.sv vy_rrc_fifo.sv vy_rrc_timer.sv vy_rrc_queue.sv vy_rrc_job.sv vy_rrc_expire.sv vy_rrc.sv vy_rrc_formal.sv --top vy_rrc_formal
prep -top vy_rrc_formal

[files]
../../../rtl/pkg/vy_pkg.sv
../../../rtl/common/vy_assert.svh
../../../rtl/rrc/vy_rrc_fifo.sv
../../../rtl/rrc/vy_rrc_timer.sv
../../../rtl/rrc/vy_rrc_queue.sv
../../../rtl/rrc/vy_rrc_job.sv
../../../rtl/rrc/vy_rrc_expire.sv
../../../rtl/rrc/vy_rrc.sv
vy_rrc_formal.sv
