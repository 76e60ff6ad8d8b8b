`verilator_config
// Constants that name numbers of the interface document which no logic reads:
// the shortest reset, and the reserved bytes of the completion record
lint_off -rule UNUSEDPARAM -file "*/snk_pkg.sv" -match "*'MinResetCycles'*"
lint_off -rule UNUSEDPARAM -file "*/snk_pkg.sv" -match "*'RecReserved0'*"
lint_off -rule UNUSEDPARAM -file "*/snk_pkg.sv" -match "*'RecReserved1'*"
// Units retire in issue order, so the sequencer needs no tag; it stays on the
// interface for waveforms and checkers
lint_off -rule UNUSEDSIGNAL -file "*/snk_uop_if.sv" -match "*retire_tag*"
// A plain signal name; Verilator renames it in the generated C++
lint_off -rule SYMRSVDWORD -file "*/snk_job_if.sv" -match "*abort*"
