dv/tb/kd_tb_pkg.sv
dv/tb/tb_adc.sv
dv/tb/tb_gain.sv
dv/tb/tb_apb.sv
dv/tb/tb_axis_sink.sv
dv/tb/tb_scoreboard.sv
dv/tb/tb_echo.sv
dv/tb/tb_cover.sv
dv/tb/tb_top.sv
