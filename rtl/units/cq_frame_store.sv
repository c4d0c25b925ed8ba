// =============================================================================
// cq_frame_store.sv  Record buffer RAM with toggle and read-and-clear
// =============================================================================

module cq_frame_store
  import cq_pkg::*;
#(
    parameter  int WORDS    = LAYER_MAX * RECORD_BEATS,
    localparam int AddressW = $clog2(WORDS),
    localparam int OffsetW  = $clog2(BEAT_W)
) (
    input  logic clk,
    input  logic rst_n,
    output logic ready,

    // bit toggle, takes the port ahead of a read
    input logic                toggle_valid,
    input logic [AddressW-1:0] toggle_address,
    input logic [ OffsetW-1:0] toggle_offset,

    // word read that clears the word behind it
    input  logic                read_valid,
    input  logic [AddressW-1:0] read_address,
    output logic                out_valid,
    output logic [  BEAT_W-1:0] out_data
);

  // ===========================================================================
  // Types
  // ===========================================================================

  typedef struct packed {
    logic                valid;
    logic                toggle;
    logic [AddressW-1:0] address;
    logic [OffsetW-1:0]  offset;
  } operation_t;

  typedef struct packed {
    logic                valid;
    logic [AddressW-1:0] address;
    logic [BEAT_W-1:0]   data;
  } write_t;

  // ===========================================================================
  // Initialization sweep
  // ===========================================================================

  logic                sweeping;
  logic [AddressW-1:0] sweep_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweeping      <= 1'b1;
      sweep_address <= '0;
    end else if (sweeping) begin
      sweep_address <= sweep_address + 1'b1;
      if (sweep_address == AddressW'(WORDS - 1)) sweeping <= 1'b0;
    end
  end

  assign ready = !sweeping;

  // ===========================================================================
  // Operation pipeline
  // ===========================================================================

  operation_t                issue;
  operation_t                stage_one;
  operation_t                stage_two;
  write_t                    write_now;
  write_t                    write_one;
  write_t                    write_two;
  logic       [  BEAT_W-1:0] ram_data;
  logic       [  BEAT_W-1:0] current;
  logic       [AddressW-1:0] ram_read_address;
  logic                      ram_write;
  logic       [AddressW-1:0] ram_write_address;
  logic       [  BEAT_W-1:0] ram_write_data;

  always_comb begin
    issue = '{
        valid: toggle_valid || read_valid,
        toggle: toggle_valid,
        address: read_address,
        offset: toggle_offset
    };
    if (toggle_valid) issue.address = toggle_address;
  end

  assign ram_read_address = issue.address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_one.valid <= 1'b0;
      stage_two.valid <= 1'b0;
      write_now.valid <= 1'b0;
      write_one.valid <= 1'b0;
      write_two.valid <= 1'b0;
    end else begin
      stage_one.valid <= issue.valid;
      stage_two.valid <= stage_one.valid;
      write_now.valid <= stage_two.valid;
      write_one.valid <= write_now.valid;
      write_two.valid <= write_one.valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_one.toggle  <= issue.toggle;
    stage_one.address <= issue.address;
    stage_one.offset  <= issue.offset;
    stage_two.toggle  <= stage_one.toggle;
    stage_two.address <= stage_one.address;
    stage_two.offset  <= stage_one.offset;
    write_now.address <= stage_two.address;
    write_now.data    <= stage_two.toggle ? (current ^ (BEAT_W'(1) << stage_two.offset)) : '0;
    write_one.address <= write_now.address;
    write_one.data    <= write_now.data;
    write_two.address <= write_one.address;
    write_two.data    <= write_one.data;
  end

  // A word written up to three cycles after this read was issued is not in
  // the RAM data yet, so the newest such write is forwarded.
  always_comb begin
    current = ram_data;
    if (write_two.valid && write_two.address == stage_two.address) current = write_two.data;
    if (write_one.valid && write_one.address == stage_two.address) current = write_one.data;
    if (write_now.valid && write_now.address == stage_two.address) current = write_now.data;
  end

  assign out_valid         = stage_two.valid && !stage_two.toggle;
  assign out_data          = current;

  // ===========================================================================
  // RAM
  // ===========================================================================

  assign ram_write         = sweeping || write_now.valid;
  assign ram_write_address = sweeping ? sweep_address : write_now.address;
  assign ram_write_data    = sweeping ? '0 : write_now.data;

  cq_sram_2p #(
      .WORDS(WORDS),
      .WIDTH(BEAT_W)
  ) u_ram (
      .clk          (clk),
      .read_enable  (issue.valid),
      .read_address (ram_read_address),
      .read_data    (ram_data),
      .write_enable (ram_write),
      .write_address(ram_write_address),
      .write_data   (ram_write_data)
  );

endmodule
