+incdir+common
track/vy_track_pkg.sv
common/vy_ram_1r1w.sv
track/vy_track_sense.sv
track/vy_track_pipe.sv
track/vy_track_lookup.sv
track/vy_track_alarm.sv
track/vy_track_regs.sv
track/vy_track.sv
