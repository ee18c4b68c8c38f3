# vy_track_alarm: count, level, room, push and drop decisions against an expected
# count, and one freely chosen alarm followed from its push to its pop, so no entry
# is lost, duplicated or reordered. Full proof by k-induction.
[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DFORMAL -I. vy_track_pkg.sv vy_track_alarm.sv vy_track_alarm_harness.sv --top vy_track_alarm_harness
prep -top vy_track_alarm_harness

[files]
../../../rtl/track/vy_track_pkg.sv
../../../rtl/common/vy_assert.svh
../../../rtl/track/vy_track_alarm.sv
vy_track_alarm_harness.sv
