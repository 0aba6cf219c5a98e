dv/common/clm_tb_reset.sv
dv/unit/clm_regs/tb_clm_regs.sv
