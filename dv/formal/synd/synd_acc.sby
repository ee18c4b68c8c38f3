# Syndrome result of vy_synd_acc into the end decision of vy_sched_ctrl: a full
# proof by k-induction and a cover run that reaches zero and nonzero results and a
# held success.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. vy_pkg.sv vy_gf_pkg.sv vy_synd_window.sv vy_synd_prod.sv vy_synd_acc.sv vy_sched_ctrl.sv vy_synd_acc_check.sv vy_sched_ctrl_check.sv vy_synd_acc_harness.sv --top vy_synd_acc_harness
prep -top vy_synd_acc_harness
# The assertions of vy_sched_ctrl are proved with its real producers in pages
chformal -assert -remove c:u_ctrl.*
opt_clean

[files]
../../../rtl/pkg/vy_pkg.sv
../../../rtl/pkg/vy_gf_pkg.sv
../../../rtl/common/vy_assert.svh
../../../rtl/synd/vy_synd_window.sv
../../../rtl/synd/vy_synd_prod.sv
../../../rtl/synd/vy_synd_acc.sv
../../../rtl/sched/vy_sched_ctrl.sv
vy_synd_acc_check.sv
vy_sched_ctrl_check.sv
vy_synd_acc_harness.sv
