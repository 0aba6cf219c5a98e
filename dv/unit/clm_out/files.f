dv/common/clm_tb_reset.sv
dv/unit/clm_out/tb_clm_out.sv
dv/sva/clm_out_order_model.sv
dv/sva/clm_out_sva.sv
