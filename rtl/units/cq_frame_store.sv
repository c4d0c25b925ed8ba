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

  operation_t              request;
  operation_t              stage_one;
  operation_t              stage_two;
  write_t                  write_now;
  write_t                  write_one;
  write_t                  write_two;
  logic       [BEAT_W-1:0] ram_data;
  logic       [BEAT_W-1:0] current;

  // Every RAM input leaves a flop. The request register adds a cycle ahead
  // of the RAM, and the sweep shares the write register with the operations.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request.valid   <= 1'b0;
      stage_one.valid <= 1'b0;
      stage_two.valid <= 1'b0;
      write_now.valid <= 1'b0;
      write_one.valid <= 1'b0;
      write_two.valid <= 1'b0;
    end else begin
      request.valid   <= toggle_valid || read_valid;
      stage_one.valid <= request.valid;
      stage_two.valid <= stage_one.valid;
      write_now.valid <= sweeping || stage_two.valid;
      write_one.valid <= write_now.valid;
      write_two.valid <= write_one.valid;
    end
  end

  always_ff @(posedge clk) begin
    request.toggle  <= toggle_valid;
    request.address <= toggle_valid ? toggle_address : read_address;
    request.offset  <= toggle_offset;
  end

  // Sweep writes are forwarded like any other write, which is harmless
  // because they carry the zeros the RAM will hold.
  always_ff @(posedge clk) begin
    stage_one.toggle  <= request.toggle;
    stage_one.address <= request.address;
    stage_one.offset  <= request.offset;
    stage_two.toggle  <= stage_one.toggle;
    stage_two.address <= stage_one.address;
    stage_two.offset  <= stage_one.offset;
    write_now.address <= sweeping ? sweep_address : stage_two.address;
    if (sweeping || !stage_two.toggle) write_now.data <= '0;
    else write_now.data <= current ^ (BEAT_W'(1) << stage_two.offset);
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

  assign out_valid = stage_two.valid && !stage_two.toggle;
  assign out_data  = current;

  // ===========================================================================
  // RAM
  // ===========================================================================

  cq_sram_2p #(
      .WORDS(WORDS),
      .WIDTH(BEAT_W)
  ) u_ram (
      .clk              (clk),
      .next_read_enable (1'b0),
      .next_read_address('0),
      .read_enable      (request.valid),
      .read_address     (request.address),
      .read_data        (ram_data),
      .write_enable     (write_now.valid),
      .write_address    (write_now.address),
      .write_data       (write_now.data)
  );

endmodule
