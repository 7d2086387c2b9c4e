dv/unit/ram/tb_ram_case.sv
dv/unit/ram/tb_ram.sv
