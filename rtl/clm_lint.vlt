`verilator_config

// Package constants are shared by every unit, and each unit uses only some
lint_off -rule UNUSEDPARAM -file "*/clm_pkg.sv"

// Units take the whole settings struct and use only their own fields
lint_off -rule UNUSEDSIGNAL -file "*/clm_*.sv" -match "*'i_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/clm_*.sv" -match "*'i_pix_cfg'*"

// Stream stage registers carry the whole struct, and synthesis trims the fields that are not read
lint_off -rule UNUSEDSIGNAL -file "*/clm_chist.sv" -match "*'event_r'*"
lint_off -rule UNUSEDSIGNAL -file "*/clm_coinc.sv" -match "*'beat2_r'*"

// Field and clamp functions take the whole APB word and pick their bits
lint_off -rule UNUSEDSIGNAL -file "*/clm_regs_settings.sv" -match "*function variable*'value'*"
lint_off -rule UNUSEDSIGNAL -file "*/clm_regs_bloom.sv" -match "*function variable*'value'*"

// With a single channel the odd lane serves nobody, so its half of the write stage is unused
lint_off -rule UNUSEDSIGNAL -file "*/clm_out.sv" -match "*'wr_beat_r'*"
