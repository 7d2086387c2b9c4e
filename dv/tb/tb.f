dv/tb/mh_tb_if.sv
dv/tb/mh_tb_pkg.sv
dv/tb/mh_tb_tests_pkg.sv
dv/tb/mh_tb_adapt_pkg.sv
dv/tb/mh_tb_adapt_probe.sv
dv/tb/mh_tb_cover_apb.sv
dv/tb/mh_tb_cover.sv
dv/tb/tb_top.sv
