+incdir+../tb
../tb/vy_tb_pkg.sv
../tb/vy_axil_master.sv
vy_track_src.sv
vy_track_sink.sv
vy_track_trace.sv
vy_track_cover.sv
tb_track.sv
