dv/unit/clm_peak/tb_clm_peak.sv
dv/sva/clm_peak_sva.sv
