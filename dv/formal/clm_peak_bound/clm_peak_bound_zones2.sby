[options]
# Unbounded, by property-directed reachability
mode prove

[engines]
abc pdr

[script]
# The zone finder is read through the RTL file list, so that it is taken
# whole whatever files it is split into, and without its own properties,
# which use implications that read_slang does not take.
read_slang --ignore-assertions -D SYNTHESIS -D CLM_ZONES=2 -f rtl/clm_rtl.f clm_peak_probe.sv --top clm_peak_probe
read_slang -D SYNTHESIS -D FORMAL -D CLM_ZONES=2 rtl/clm_pkg.sv clm_peak_bound_proof.sv --top clm_peak_bound_proof
prep -flatten -top clm_peak_bound_proof

[files]
rtl ../../../rtl
clm_peak_probe.sv
clm_peak_bound_proof.sv
