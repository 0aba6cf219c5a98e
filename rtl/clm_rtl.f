rtl/clm_pkg.sv
rtl/clm_ln_table.sv
rtl/clm_ram_1rw.sv
rtl/clm_ram_1r1w.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeregfile_128x64.sv
rtl/clm_fe.sv
rtl/clm_spatial.sv
rtl/clm_coinc.sv
rtl/clm_chist.sv
rtl/clm_fhist.sv
rtl/clm_peak_pkg.sv
rtl/clm_peak_amb.sv
rtl/clm_peak_sel.sv
rtl/clm_peak.sv
rtl/clm_rng_pkg.sv
rtl/clm_rng_stage_a.sv
rtl/clm_rng_stage_b.sv
rtl/clm_rng_lane.sv
rtl/clm_rng.sv
rtl/clm_seq.sv
rtl/clm_regs_pkg.sv
rtl/clm_regs_bloom.sv
rtl/clm_regs_settings.sv
rtl/clm_regs_usable.sv
rtl/clm_regs.sv
rtl/clm_bloom.sv
rtl/clm_out.sv
rtl/clm_dma_pkg.sv
rtl/clm_dma_read.sv
rtl/clm_dma_burst.sv
rtl/clm_dma_resp.sv
rtl/clm_dma.sv
rtl/clm_chan.sv
rtl/clm_stat.sv
rtl/clm_top.sv
