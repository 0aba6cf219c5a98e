[options]
mode prove
# Unbounded, by k-induction over 12 steps, the least that passes
depth 12

[engines]
smtbmc bitwuzla

[script]
# As clm_chist_incr, with shots of every row in flash mode and line mode
# lines between them
read_slang --ignore-assertions -D SYNTHESIS clm_pkg.sv clm_ram_1rw_track.sv clm_chist.sv clm_chist_probe.sv --top clm_chist_probe
read_slang -D SYNTHESIS -D FORMAL clm_pkg.sv clm_chist_flash_proof.sv --top clm_chist_flash_proof
prep -flatten -top clm_chist_flash_proof

[files]
../../../rtl/clm_pkg.sv
../../../rtl/clm_chist.sv
../common/clm_ram_1rw_track.sv
clm_chist_probe.sv
clm_chist_flash_proof.sv
