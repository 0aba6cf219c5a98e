dv/unit/clm_rng_lane/tb_clm_rng_lane.sv
