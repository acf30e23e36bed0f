`verilator_config
// Waivers of make lint for Verilator, each under its reason.

// INCLUDE FILES
// Every module includes the shared localparam files and uses few of their constants.
// Without -match, Verilator 5.052 applies a -file waiver to the first inclusion of the file only.
lint_off -rule UNUSEDPARAM -file "*rtl/include/*.vh" -match "*"

// COMMON
// The synchronizer's last stage is the asynchronous reset of the block, which is its purpose.
lint_off -rule SYNCASYNCNET -file "*rtl/common/dbd_rst_sync.v"
// Bits above WIDTH in the last macro slice are padding and never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dbd_ram_sp.v" -match "*'rdata_pad'*"
// Bits above WIDTH in the last macro slice of the two-port wrapper are padding and never read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/common/dbd_ram_1r1w.v" -match "*'macro_rdata_pad'*"

// TOP LEVEL
// The preamble phase estimate is applied inside the lre derotator, and no later unit needs it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dbd_top.v" -match "*'lre_est_phase'*"

// BTP
// A window is issued whatever the state of its carrier, and det drops it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/btp/dbd_btp.v" -match "*'cfg_car_en'*"
// The due time keeps the integer clocks, so the fraction bits of the sum are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/btp/dbd_btp_due.v" -match "*'sum_total'*"

// TRK
// The tracker measures every decided header, so the header pass flag is not needed.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk.v" -match "*'hdr_res_pass'*"
// The unit queue fills are read by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk.v" -match "*'unit_count'*"
// The header result queue fills are read by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk.v" -match "*'result_count'*"
// The CORDIC magnitude never reaches the two guard bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_cordic.v" -match "*'final_x'*"
// The magnitude sum without CORDIC gain keeps the rounded quotient bits of the product.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_est.v" -match "*'mc_rounded'*"
// The Es/N0 in dB keeps the rounded quotient bits of the product.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_est.v" -match "*'esno_rounded'*"
// The derotated I keeps the rounded quotient bits of the product sum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rot.v" -match "*'sum_i'*"
// The derotated Q keeps the rounded quotient bits of the product sum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rot.v" -match "*'sum_q'*"
// The exponent table index drops the four lowest bits of the gain logarithm.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_est.v" -match "*'gain_log10'*"
// The scale keeps bits 30:15 of the shifted mantissa.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_est.v" -match "*'scale_wide'*"
// Only the seven bits below the leading one index the logarithm table.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_lg.v" -match "*'aligned'*"
// The header symbol energy keeps bits 31:8, and the carry bit is never set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rd.v" -match "*'square_sum'*"
// The stream symbol energy keeps bits 31:8, and the carry bit is never set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_wr.v" -match "*'square_sum'*"
// The interpolated phase keeps bits 31:16 of the product, modulo one cycle.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rot.v" -match "*'step_product'*"
// The sine table takes the ten top bits of the rounded phase.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rot.v" -match "*'phase_rounded'*"
// Bit 0 of the rounded I is the dropped half.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rot.v" -match "*'bumped_i'*"
// Bit 0 of the rounded Q is the dropped half.
lint_off -rule UNUSEDSIGNAL -file "*rtl/trk/dbd_trk_rot.v" -match "*'bumped_q'*"

// DMP
// The full-queue flags are read by the bound checker only.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmp/dbd_dmp.v" -match "*'end_pending'*"
// The projection keeps the rounded middle bits of the sum.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmp/dbd_dmp_demap.v" -match "*'proj_sum'*"
// The fixed shift drops the low bits of the metric difference.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmp/dbd_dmp_demap.v" -match "*'diff'*"
// The rounding bits below the LLR step are dropped.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dmp/dbd_dmp_demap.v" -match "*'rounded'*"
