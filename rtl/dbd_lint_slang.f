// Waivers of make lint for slang, one per line, each under its reason.

// Every module includes the shared localparam files and uses few of their constants.
// Verilator UNUSEDPARAM, waived for rtl/include only, still reports any other unused parameter.
-Wno-unused-parameter

// These repeat Verilator UNUSEDSIGNAL, which waives a single signal in rtl/dbd_lint.vlt.
// slang can waive one signal only by a pragma in the source, and waivers are kept out of the source.
-Wno-unused-net
-Wno-unused-but-set-net
-Wno-unused-but-set-variable
-Wno-unused-port
