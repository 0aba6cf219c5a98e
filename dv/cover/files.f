dv/cover/clm_cover_fe.sv
dv/cover/clm_cover_coinc.sv
dv/cover/clm_cover_spatial.sv
dv/cover/clm_cover_confirm.sv
dv/cover/clm_cover_peak.sv
dv/cover/clm_cover_peak_sel.sv
dv/cover/clm_cover_lane.sv
dv/cover/clm_cover_seq.sv
dv/cover/clm_cover_out.sv
dv/cover/clm_cover_bloom.sv
dv/cover/clm_cover_regs.sv
dv/cover/clm_cover_dma.sv
dv/cover/clm_cover_stat.sv
dv/cover/clm_cover_flash.sv
dv/cover/clm_cover_bind.sv
