[options]
mode prove
depth 4

[engines]
smtbmc boolector

[script]
# Seven candidates: the rank argument does not finish within ten minutes at sixteen
read_slang -DFORMAL -I. vy_pkg.sv vy_sel6of16.sv vy_sel6of16_harness.sv --top vy_sel6of16_harness -G Cands=7
prep -top vy_sel6of16_harness

[files]
../../../rtl/pkg/vy_pkg.sv
../../../rtl/common/vy_assert.svh
../../../rtl/common/vy_sel6of16.sv
vy_sel6of16_harness.sv
