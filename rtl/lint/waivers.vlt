`verilator_config
// =============================================================================
// waivers.vlt
// Lint waivers, each with its reason
// =============================================================================

// Package constants and accessors serve every unit and the testbench, so some
// are unused in any one build.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/snd_pkg.sv"

// Header accessors take the whole 128-bit header and read one field of it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/snd_pkg.sv" -match "*Bits of function variable are not used: 'hdr'*"

// Queue counts and spare handshakes observed only by the bound checkers, which
// are left out of the shipped build.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tracker/snd_cpl_tracker.sv" -match "*'free_held'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/tracker/snd_cpl_tracker.sv" -match "*'free_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_us_dma.sv" -match "*'outstanding'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_dma_post.sv" -match "*'cmd_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_dma_post.sv" -match "*'resp_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_dma_post.sv" -match "*'resp_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_dma_post.sv" -match "*'resp_out_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_dma_wr.sv" -match "*'order_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_dma_wr.sv" -match "*'skid_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_dma_cplout.sv" -match "*'beat_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_dma_cplout.sv" -match "*'beat_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_dma_cplout.sv" -match "*'hdr_in_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_dma_cplout.sv" -match "*'hdr_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_dma_cplout.sv" -match "*'hdr_count'*"

// Write IDs are the port number, so only bit 0 of BID is decoded.
lint_off -rule UNUSEDSIGNAL -file "*rtl/dma/snd_us_dma.sv" -match "*'m_axi_bid'[4:1]*"

// The host bridge tracks read progress per ring line and needs neither the
// end-of-request flag nor the tracker's busy flag, which the checkers observe.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/snd_tag_if.sv" -match "*'rel_last'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/snd_tag_if.sv" -match "*'busy'*"
