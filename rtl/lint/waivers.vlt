`verilator_config
// Package constants are shared by all units; not every build uses every one
lint_off -rule UNUSEDPARAM -file "*/snk_pkg.sv"
// Units retire in issue order, so the sequencer needs no tag; it stays on the
// interface for waveforms and checkers
lint_off -rule UNUSEDSIGNAL -file "*/snk_uop_if.sv" -match "*retire_tag*"
// A plain signal name; Verilator renames it in the generated C++
lint_off -rule SYMRSVDWORD -file "*/snk_job_if.sv" -match "*abort*"
// Regions and pools of the streamed placement, which the expander does not emit yet
lint_off -rule UNUSEDPARAM -file "*/snk_seq_expand_pkg.sv" -match "*'RegSource'*"
lint_off -rule UNUSEDPARAM -file "*/snk_seq_expand_pkg.sv" -match "*'RegPartialUp'*"
lint_off -rule UNUSEDPARAM -file "*/snk_seq_expand_pkg.sv" -match "*'RegPartialDown'*"
lint_off -rule UNUSEDPARAM -file "*/snk_seq_expand_pkg.sv" -match "*'RegWsDigit'*"
lint_off -rule UNUSEDPARAM -file "*/snk_seq_expand_pkg.sv" -match "*'RegWsCopy'*"
lint_off -rule UNUSEDPARAM -file "*/snk_seq_expand_pkg.sv" -match "*'RegWsSumNext'*"
lint_off -rule UNUSEDPARAM -file "*/snk_seq_expand_pkg.sv" -match "*'PoolSource'*"
lint_off -rule UNUSEDPARAM -file "*/snk_seq_expand_pkg.sv" -match "*'PoolPartialUp'*"
lint_off -rule UNUSEDPARAM -file "*/snk_seq_expand_pkg.sv" -match "*'PoolPartialDown'*"
