dv/unit/mutant_seq/tb_mutant_seq.sv
