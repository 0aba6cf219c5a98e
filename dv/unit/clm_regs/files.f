dv/unit/clm_regs/tb_clm_regs.sv
