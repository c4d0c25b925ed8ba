// =============================================================================
// cq_edge_if.sv  Full-edge lookups from cq_peel into the support table
// =============================================================================

interface cq_edge_if;
  import cq_pkg::*;

  logic                 req_valid;
  logic [EDGE_W-1:0]    req_addr;
  logic                 rsp_valid;
  logic                 rsp_full;
  logic [STEP_W-1:0]    steps;

  modport grow (
    input  req_valid,
    input  req_addr,
    output rsp_valid,
    output rsp_full,
    output steps
  );

  modport peel (
    output req_valid,
    output req_addr,
    input  rsp_valid,
    input  rsp_full,
    input  steps
  );
endinterface
