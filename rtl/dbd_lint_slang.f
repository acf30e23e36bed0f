// Waivers of make lint for slang, one per line, each under its reason.

// Every module includes the shared localparam files and uses few of their constants.
// Verilator UNUSEDPARAM, waived for rtl/include only, still reports any other unused parameter.
-Wno-unused-parameter

// The classes below repeat Verilator UNUSEDSIGNAL, which can waive a single signal in
// rtl/dbd_lint.vlt, while slang can waive a single signal only by a pragma in the source.
// An unused net is reported by Verilator UNUSEDSIGNAL.
-Wno-unused-net
// A net that is driven and never read is reported by Verilator UNUSEDSIGNAL.
-Wno-unused-but-set-net
// A variable that is assigned and never read is reported by Verilator UNUSEDSIGNAL.
-Wno-unused-but-set-variable
// An unused input port is reported by Verilator UNUSEDSIGNAL.
-Wno-unused-port
