# vy_sel6of16 at its 16 candidates, the same complete BMC as sel6of16.sby, with
# the rank steps assumed in the contract task. It is listed in FORMAL_KNOWN_FAIL,
# because neither task finishes here within ten minutes.
[tasks]
contract
ranks

[options]
mode bmc
depth 5

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. vy_pkg.sv vy_sel6of16.sv vy_sel6of16_contract.sv vy_sel6of16_ranks.sv vy_sel6of16_harness.sv --top vy_sel6of16_harness --unroll-limit 20000
prep -top vy_sel6of16_harness
contract: chformal -assert2assume c:u_ranks.*
ranks: chformal -assert -remove c:u_contract.*
opt_clean

[files]
../../../rtl/pkg/vy_pkg.sv
../../../rtl/common/vy_assert.svh
../../../rtl/common/vy_sel6of16.sv
vy_sel6of16_contract.sv
vy_sel6of16_ranks.sv
vy_sel6of16_harness.sv
