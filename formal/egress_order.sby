# =============================================================================
# egress_order.sby  Record order of cq_egress
# =============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
vcd_sim on
timeout 300

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang --no-synthesis-define -D CQ_MAX_DISTANCE=3 -f egress.f --top cq_egress_formal
prep -top cq_egress_formal

[file egress.f]
cq_pkg.sv
cq_arm_if.sv
cq_record_if.sv
cq_status_if.sv
cq_fifo.sv
cq_egress.sv
cq_egress_formal.sv

[files]
../rtl/cq_pkg.sv
../rtl/if/cq_arm_if.sv
../rtl/if/cq_record_if.sv
../rtl/if/cq_status_if.sv
../rtl/common/cq_fifo.sv
../rtl/units/cq_egress.sv
cq_egress_formal.sv
