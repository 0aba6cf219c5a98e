#!/usr/bin/env python3
"""Writes the Yosys script that proves m83 on the netlists of run.py --prove.

Run it in build/mutants/equiv/m83_default after

    run.py --prove m83 --strategy equiv --top clm_top \
        --cut clm_fe,clm_coinc,clm_chist,clm_peak,clm_fhist,clm_seq,clm_rng,clm_out,clm_dma,clm_stat

and pipe its output to yosys. The mutant really changes the lower-side flag
history of channel 0's spatial stage, so those bits are split off and their
names hidden on both sides. They are then left out of the matching and are
never assumed equal, and every other signal, the outputs included, must
still be proved.
"""

STAGE = r"g_chan\[0\].u_chan.u_spatial."

# Bits of the lower side (NBR_LO is the low half of each packed vector)
LOWER_BITS = {
    "nbr_in": 19,
    "nbr_valid_r": 16,
    "nbr_tag_r": 96,
    "nbr_flag_r": 128,
    "look_hit": 3,
    "look_line": 24,
    "nbr_confirm": 8,
}

names = [r"w:g_chan\[0\].sp_flag_lo", r"w:g_chan\[0\].u_chan.i_sp_flag_lo",
         "w:" + STAGE + "i_flag_lo"]
for wire, count in LOWER_BITS.items():
    names += ["w:" + STAGE + wire + r"\[%d\]" % bit for bit in range(count)]

print("read_rtlil gold.il")
print("read_rtlil gate.il")
print("splitnets " + " ".join("w:" + STAGE + wire for wire in LOWER_BITS))
# Both sides must hold every name, or a pattern has missed
print("select -assert-count %d %s" % (2 * len(names), " ".join(names)))
print("rename -hide " + " ".join(names))
print("equiv_make gold gate equiv")
print("hierarchy -top equiv")
print("equiv_struct")
print("equiv_simple -seq 2")
print("equiv_induct -seq 2")
print("equiv_status -assert")
