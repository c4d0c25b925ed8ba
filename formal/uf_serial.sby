# =============================================================================
# uf_serial.sby  Request order and links of cq_uf from every port
# =============================================================================

[tasks]
order
links
cover

[options]
order: mode prove
order: depth 4
links: mode prove
links: depth 3
cover: mode cover
cover: depth 16
vcd_sim on
timeout 300

[engines]
order: smtbmc bitwuzla
links: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
order: read_slang --no-synthesis-define -D CQ_MAX_DISTANCE=5 -f uf.f -G LINKS=0 --top cq_uf_serial_formal
links: read_slang --no-synthesis-define -D CQ_MAX_DISTANCE=5 -f uf.f -G LINKS=1 --top cq_uf_serial_formal
cover: read_slang --no-synthesis-define -D CQ_MAX_DISTANCE=5 -f uf.f -G LINKS=1 --top cq_uf_serial_formal
hierarchy -top cq_uf_serial_formal
proc
cutpoint w:u_uf.walker_busy w:u_uf.walker_request w:u_uf.walker_current w:u_uf.walker_halve_valid w:u_uf.walker_halve_addr w:u_uf.walker_halve_word w:u_uf.walker_found w:u_uf.walker_result
cutpoint w:u_uf.side_state w:u_uf.side_vertex w:u_uf.side_word w:u_uf.side_start_defect w:u_uf.side_at_start
cutpoint w:u_uf.issued_valid w:u_uf.issued_word w:u_uf.issued_id w:u_uf.return_valid w:u_uf.return_id w:u_uf.return_word w:u_uf.bank_init_done w:u_uf.bank_scrub_done w:u_uf.halve_accept
links: cutpoint w:u_uf.u_commit.head_req
prep -top cq_uf_serial_formal

[file uf.f]
cq_pkg.sv
cq_uf_pkg.sv
cq_uf_if.sv
cq_fifo.sv
cq_sram_pkg.sv
cq_sram_2p.sv
cq_uf_bank.sv
cq_uf_walker.sv
cq_uf_side.sv
cq_uf_assign.sv
cq_uf_schedule.sv
cq_uf_commit.sv
cq_uf.sv
cq_uf_serial_formal.sv

[files]
../rtl/cq_pkg.sv
../rtl/units/cq_uf_pkg.sv
../rtl/if/cq_uf_if.sv
../rtl/common/cq_fifo.sv
../rtl/common/cq_sram_pkg.sv
../rtl/common/cq_sram_2p.sv
../rtl/units/cq_uf_bank.sv
../rtl/units/cq_uf_walker.sv
../rtl/units/cq_uf_side.sv
../rtl/units/cq_uf_assign.sv
../rtl/units/cq_uf_schedule.sv
../rtl/units/cq_uf_commit.sv
../rtl/units/cq_uf.sv
cq_uf_serial_formal.sv
