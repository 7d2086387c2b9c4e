dv/unit/slice/tb_slice.sv
