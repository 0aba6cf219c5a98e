+incdir+dv/top
dv/top/clm_tb_cfg_pkg.sv
dv/top/clm_tb_spad_pkg.sv
dv/top/clm_tb_sb_pkg.sv
dv/top/clm_tb_apb_if.sv
dv/top/clm_tb_laser_mon.sv
dv/top/clm_tb_axis_sink.sv
dv/top/clm_tb_axi_mem.sv
dv/top/tb_top.sv
-f dv/cover/files.f
dv/sva/clm_chist_sva.sv
dv/sva/clm_fhist_sva.sv
dv/sva/clm_peak_sva.sv
dv/sva/clm_coinc_model.sv
dv/sva/clm_coinc_sva.sv
dv/sva/clm_chan_sva.sv
dv/sva/clm_spatial_sva.sv
dv/sva/clm_out_order_model.sv
dv/sva/clm_out_sva.sv
dv/sva/clm_bloom_sva.sv
dv/sva/clm_seq_sva.sv
dv/sva/clm_top_sva.sv
