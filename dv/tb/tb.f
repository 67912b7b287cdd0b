dv/model/mqv_model_pkg.sv
dv/model/mqv_dis_model_pkg.sv
dv/tb/mqv_tb_pkg.sv
dv/tb/mqv_tb_report.sv
dv/tb/mqv_tb_crd_pkg.sv
dv/tb/mqv_tb_dis_pkg.sv
dv/tb/mqv_tb_scoreboard.sv
dv/tb/mqv_tb_axis_src.sv
dv/tb/mqv_tb_axis_sink.sv
dv/tb/mqv_tb_apb_bfm.sv
dv/tb/mqv_tb_fabric.sv
dv/tb/mqv_tb_core_monitor.sv
dv/tb/mqv_tb_credit_mon.sv
dv/tb/mqv_tb_shift_check.sv
dv/tb/mqv_tb_progress.sv
dv/tb/mqv_tb_test.sv
dv/tb/mqv_tb_core_wrap.sv
dv/tb/tb_mqv_chassis.sv
