# =============================================================================
# frame_order.sby  Record header order of cq_frame
# =============================================================================

[tasks]
prove_d3
prove_d5
cover

[options]
prove_d3: mode prove
prove_d3: depth 10
prove_d5: mode prove
prove_d5: depth 10
cover: mode cover
cover: depth 30
vcd_sim on
timeout 300

[engines]
smtbmc bitwuzla

[script]
prove_d3: read_slang --no-synthesis-define -D CQ_MAX_DISTANCE=3 -f frame.f -G GROUP_MAX=4 --top cq_frame_formal
prove_d5: read_slang --no-synthesis-define -D CQ_MAX_DISTANCE=5 -f frame.f -G GROUP_MAX=10 --top cq_frame_formal
cover: read_slang --no-synthesis-define -D CQ_MAX_DISTANCE=3 -f frame.f -G GROUP_MAX=4 --top cq_frame_formal
prep -top cq_frame_formal

[file frame.f]
cq_pkg.sv
cq_bank_if.sv
cq_commit_if.sv
cq_correction_if.sv
cq_record_if.sv
cq_fifo.sv
cq_sram_pkg.sv
cq_sram_2p.sv
cq_frame_release.sv
cq_frame_store.sv
cq_frame.sv
cq_frame_formal.sv

[files]
../rtl/cq_pkg.sv
../rtl/if/cq_bank_if.sv
../rtl/if/cq_commit_if.sv
../rtl/if/cq_correction_if.sv
../rtl/if/cq_record_if.sv
../rtl/common/cq_fifo.sv
../rtl/common/cq_sram_pkg.sv
../rtl/common/cq_sram_2p.sv
../rtl/units/cq_frame_release.sv
../rtl/units/cq_frame_store.sv
../rtl/units/cq_frame.sv
cq_frame_formal.sv
