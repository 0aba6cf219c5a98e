#!/usr/bin/env python3
"""Writes the Yosys script that proves m85 on the netlists of run.py --prove.

Run it in build/mutants/equiv/m85_<build> after

    run.py --prove m85 --strategy equiv --top clm_spatial_legal \
        --wrap dv/mutants/proofs/clm_spatial_legal.sv

and pipe its output to yosys. The mutant really changes the stage's own hit
word in idle cycles, and with it the hit history and the registered window,
so those names are hidden on both sides. They are then left out of the
matching and are never assumed equal, and every other signal, the outputs
included, must still be proved. The flags of a cycle come from the
registered window of the cycle before, which comes from the beat before
that and from at most four beats of history (default build), so six steps
reach back to hit words that were all written inside the steps. The
induction runs over eight. In every state of the wrapper's gate counter,
the unreachable ones included, a beat that is not a first beat follows
another beat, so the induction needs no invariant of its own.
"""

STAGE = "u_spatial."
HIDDEN = ["beat_columns", "window_columns", "window_columns_r"]
# One register per beat of history, after the memory is mapped, and the
# window's line and the SPAD count, which are local to their blocks and
# named with the blocks' numbers
HISTORY = "w:" + STAGE + r"column_hist_r\[*\]"
LOCALS = ["w:" + STAGE + "$*.line", "w:" + STAGE + "$*.count"]

names = ["w:" + STAGE + wire for wire in HIDDEN]

print("read_rtlil gold.il")
print("read_rtlil gate.il")
# Both sides must hold every name, or a pattern has missed
print("select -assert-count %d %s" % (2 * len(names), " ".join(names)))
print("select -assert-min 2 " + HISTORY)
for local in LOCALS:
    print("select -assert-count 2 " + local)
print("rename -hide " + " ".join(names + [HISTORY] + LOCALS))
print("equiv_make gold gate equiv")
print("hierarchy -top equiv")
print("equiv_struct")
print("equiv_simple -seq 2")
print("equiv_induct -seq 8")
print("equiv_status -assert")
