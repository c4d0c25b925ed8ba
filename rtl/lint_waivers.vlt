// =============================================================================
// lint_waivers.vlt  Verilator lint waivers
// =============================================================================

`verilator_config

// The package mirrors every constant of the specification and the C register
// header, including the reserved TUSER bit and latencies that units meet by
// construction rather than by reference
lint_off -rule UNUSEDPARAM -file "*rtl/cq_pkg.sv"

// The pool word index is sized for record beats and the pool uses only the
// packet-beat bits of it
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cq_desc_if.sv" -match "*read_word*"

// One geometry serves graph, grow and peel; the graph reads only bank,
// distance, layers and top
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/cq_graph_if.sv" -match "*geometry*"

// Port A of every two-port macro only writes, so its read data output is left
// open
lint_off -rule PINCONNECTEMPTY -file "*rtl/common/cq_sram_2p.sv" -match "*A_DOUT*"
