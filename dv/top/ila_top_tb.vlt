`verilator_config

// The drivers and the scoreboard keep their own bookkeeping in blocking assignments, which later
// statements of the same edge read. Only the port signals are driven with nonblocking ones.
lint_off -rule BLKSEQ -file "*dv/top/ila_top_tb.sv"

// Testbench variables start from their declared values before any process runs, which avoids a
// race at time zero with the processes that later assign them.
lint_off -rule PROCASSINIT -file "*dv/top/ila_top_tb.sv"

// The queues that hand lookups and commands from a driver to the scoreboard are filled by one
// process and emptied by the other.
lint_off -rule MULTIDRIVENPROC -file "*dv/top/ila_top_tb.sv" -match "*lookup_inflight*"
lint_off -rule MULTIDRIVENPROC -file "*dv/top/ila_top_tb.sv" -match "*cpl_expect*"

// The register driver appends reads and removes answered ones, and the scoreboard marks the read
// taken in a cycle and gives a counter read its value. The scoreboard looks for the oldest read not
// yet taken, which is the same item whichever process runs first at the edge.
lint_off -rule MULTIDRIVENPROC -file "*dv/top/ila_top_tb.sv" -match "*'reads'*"

// The case file classes live in their package.
lint_off -rule DECLFILENAME -file "*dv/top/ila_case_pkg.sv"

// The lint does not follow class members through handles and reports every member as unused.
lint_off -rule UNUSEDSIGNAL -file "*dv/top/ila_case_pkg.sv"
