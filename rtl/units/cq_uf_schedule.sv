// =============================================================================
// cq_uf_schedule.sv  Bank reads and hand-off ports of the walker pool
// =============================================================================

module cq_uf_schedule
  import cq_pkg::*;
  import cq_uf_pkg::*;
(
    input  logic         [ UF_ENTRY_W-1:0]                 head,
    input  logic         [    UF_POOL-1:0]                 walker_busy,
    input  logic         [    UF_POOL-1:0][UF_ENTRY_W-1:0] walker_owner,
    input  logic         [    UF_POOL-1:0]                 walker_owner_side,
    input  logic         [    UF_POOL-1:0]                 walker_request,
    input  logic         [    UF_POOL-1:0][  VERTEX_W-1:0] walker_current,
    input  logic         [    UF_POOL-1:0][ UF_BANK_W-1:0] walker_bank,
    input  logic         [    UF_POOL-1:0]                 walker_found,
    input  cq_uf_found_t [    UF_POOL-1:0]                 walker_result,
    output logic         [    UF_POOL-1:0]                 walker_end,
    output logic         [UF_HANDOFFS-1:0]                 handoff_valid,
    output logic         [UF_HANDOFFS-1:0][ UF_SIDE_W-1:0] handoff_side,
    output cq_uf_found_t [UF_HANDOFFS-1:0]                 handoff_found,
    output logic         [   UF_BANKS-1:0]                 read_valid,
    output logic         [   UF_BANKS-1:0][   UF_POOL-1:0] bank_grant,
    output logic         [   UF_BANKS-1:0][  VERTEX_W-1:0] read_vertex,
    output logic         [   UF_BANKS-1:0][ UF_POOL_W-1:0] read_id
);

  logic [UF_POOL-1:0][UF_HANDOFF_W-1:0] walker_port;

  for (genvar walker = 0; walker < UF_POOL; walker++) begin : g_port
    assign walker_port[walker] = UF_HANDOFF_W'(walker_owner[walker])
                               + UF_HANDOFF_W'({walker_owner_side[walker], 1'b0});
  end

  // ===========================================================================
  // Walker age
  // ===========================================================================

  // A walker is older than another when its side is nearer the head, side a
  // before side b. Banks and hand-off ports serve the oldest walker first.
  // Busy walkers hold distinct sides, so one compare serves both orders of a
  // pair. The row of a free walker is never used.
  logic [UF_POOL-1:0][UF_SIDE_W-1:0] walker_age;
  logic [UF_POOL-1:0][  UF_POOL-1:0] older;

  always_comb begin
    for (int walker = 0; walker < UF_POOL; walker++) begin
      walker_age[walker] = {walker_owner[walker] - head, walker_owner_side[walker]};
    end
    older = '0;
    for (int walker = 0; walker < UF_POOL; walker++) begin
      for (int other = 0; other < walker; other++) begin
        logic below;

        below                = walker_age[other] < walker_age[walker];
        older[walker][other] = walker_busy[other] && below;
        older[other][walker] = walker_busy[walker] && !below;
      end
    end
  end

  // ===========================================================================
  // Hand-off
  // ===========================================================================

  // Side 2*entry + side listens to port (entry + 2*side) mod UF_HANDOFFS, so
  // consecutive finds and both sides of a union use different ports. A walker
  // whose port is taken by an older one keeps its end for a later cycle.
  always_comb begin
    handoff_valid = '0;
    handoff_side  = '0;
    handoff_found = '0;
    walker_end    = '0;
    for (int walker = 0; walker < UF_POOL; walker++) begin
      logic beaten;

      beaten = 1'b0;
      for (int other = 0; other < UF_POOL; other++) begin
        if (older[walker][other] && walker_found[other]
            && (walker_port[other] == walker_port[walker])) begin
          beaten = 1'b1;
        end
      end
      walker_end[walker] = walker_found[walker] && !beaten;
    end
    for (int port = 0; port < UF_HANDOFFS; port++) begin
      for (int walker = 0; walker < UF_POOL; walker++) begin
        if (walker_end[walker] && (walker_port[walker] == UF_HANDOFF_W'(port))) begin
          handoff_valid[port] = 1'b1;
          handoff_side[port]  = handoff_side[port] | {walker_owner[walker], walker_owner_side[walker]};
          handoff_found[port] = handoff_found[port] | walker_result[walker];
        end
      end
    end
  end

  // ===========================================================================
  // Bank scheduling
  // ===========================================================================

  // Each bank reads for the oldest walker that waits on it, so a bank conflict
  // only delays the younger request. The grant is one-hot and the read
  // address an AND-OR of the cursors.
  always_comb begin
    read_valid  = '0;
    read_id     = '0;
    read_vertex = '0;
    bank_grant  = '0;
    for (int bank = 0; bank < UF_BANKS; bank++) begin
      logic [UF_POOL-1:0] wanting;

      for (int walker = 0; walker < UF_POOL; walker++) begin
        wanting[walker] = walker_request[walker] && (walker_bank[walker] == UF_BANK_W'(bank));
      end
      for (int walker = 0; walker < UF_POOL; walker++) begin
        bank_grant[bank][walker] = wanting[walker] && !(|(wanting & older[walker]));
      end
      read_valid[bank] = |wanting;
      for (int walker = 0; walker < UF_POOL; walker++) begin
        if (bank_grant[bank][walker]) begin
          read_id[bank]     = read_id[bank] | UF_POOL_W'(walker);
          read_vertex[bank] = read_vertex[bank] | walker_current[walker];
        end
      end
    end
  end

endmodule
