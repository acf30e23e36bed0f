// Waivers of make lint for slang on the build with SRAM macros, each under its reason.

// The bank selects of the macro branches in rtl/common/dbd_ram_sp.v and dbd_ram_1r1w.v scale an
// unsigned bank index by the padded word width, an integer parameter. Every other line is the
// same in the flop build, where this warning stays on.
-Wno-arith-op-mismatch
