-f rtl/tvr.f
--timescale 1ps/1ps
+incdir+dv/tb
+incdir+dv/tests
-CFLAGS -DVL_USER_FINISH
-CFLAGS -DVL_USER_STOP
dv/tb/tvr_tb_pkg.sv
dv/ref/tvr_ref_pkg.sv
dv/models/tvr_apb_master.sv
dv/models/tvr_dvfs_driver.sv
dv/models/tvr_dl_model.sv
dv/models/tvr_plant.sv
dv/models/tvr_eadc_model.sv
dv/models/tvr_iadc_model.sv
dv/models/tvr_sensor_model.sv
dv/ref/tvr_ref_mon.sv
dv/tb/tvr_edge_checker.sv
dv/coverage/tvr_cover.sv
dv/tb/tvr_tb_top.sv
dv/tb/tvr_tb_exit.cpp
