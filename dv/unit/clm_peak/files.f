dv/unit/clm_peak/tb_clm_peak.sv
