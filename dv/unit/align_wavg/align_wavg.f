dv/unit/align_wavg/tb_align_wavg.sv
