dv/unit/eq_adapt/tb_eq_adapt.sv
