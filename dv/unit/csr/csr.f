dv/tb/mh_tb_cover_apb.sv
dv/unit/csr/tb_csr.sv
