# =============================================================================
# ingress_epoch.sby  Epoch switch points of cq_ingress
# =============================================================================

[tasks]
prove_d3
prove_d5
head
cover

[options]
prove_d3: mode prove
prove_d5: mode prove
head: mode bmc
head: depth 20
cover: mode cover
cover: depth 16
vcd_sim on
timeout 300

[engines]
prove_d3: abc pdr
prove_d5: abc pdr
head: smtbmc --nopresat bitwuzla
cover: smtbmc bitwuzla

[script]
prove_d3: read_slang --no-synthesis-define -D CQ_MAX_DISTANCE=3 -f ingress.f --top cq_ingress_formal
prove_d5: read_slang --no-synthesis-define -D CQ_MAX_DISTANCE=5 -f ingress.f --top cq_ingress_formal
head: read_slang --no-synthesis-define -D CQ_MAX_DISTANCE=3 -f ingress.f -G HEAD_CHECK=1 --top cq_ingress_formal
cover: read_slang --no-synthesis-define -D CQ_MAX_DISTANCE=3 -f ingress.f -G HEAD_CHECK=1 --top cq_ingress_formal
prep -top cq_ingress_formal

[file ingress.f]
cq_pkg.sv
cq_bank_if.sv
cq_arm_if.sv
cq_desc_if.sv
cq_status_if.sv
cq_fifo.sv
cq_sram_pkg.sv
cq_sram_2p.sv
cq_ingress.sv
cq_ingress_events.sv
cq_ingress_queue.sv
cq_ingress_formal.sv

[files]
../rtl/cq_pkg.sv
../rtl/if/cq_bank_if.sv
../rtl/if/cq_arm_if.sv
../rtl/if/cq_desc_if.sv
../rtl/if/cq_status_if.sv
../rtl/common/cq_fifo.sv
../rtl/common/cq_sram_pkg.sv
../rtl/common/cq_sram_2p.sv
../rtl/units/cq_ingress.sv
../rtl/units/cq_ingress_events.sv
../rtl/units/cq_ingress_queue.sv
cq_ingress_formal.sv
