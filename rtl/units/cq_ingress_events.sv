// =============================================================================
// cq_ingress_events.sv  Event extraction against the reference and pool
// =============================================================================

module cq_ingress_events
  import cq_pkg::*;
#(
    parameter int BEAT_COUNT_W = $clog2(PACKET_BEATS + 1),
    parameter int WORD_W       = $clog2(PACKET_BEATS)
) (
    input logic clk,
    input logic rst_n,

    // beats of the round stream
    input logic                    beat_fire,
    input logic [BEAT_COUNT_W-1:0] beat_count,
    input logic [      BEAT_W-1:0] beat_data,

    // packet context and its resolution
    input logic                            store_now,
    input logic                            accept_now,
    input logic                            packet_final,
    input logic                            packet_transition,
    input logic                            packet_drop,
    input logic [POOL_W-1:0]               packet_slot,
    input logic [DIST_W-1:0]               round_distance,
    input logic [GRAPHS-1:0][STAB_MAX-1:0] valid_mask,

    // pool read port
    input  logic              read_enable,
    input  logic [POOL_W-1:0] read_slot,
    input  logic [WORD_W-1:0] read_word,
    output logic [BEAT_W-1:0] read_data
);

  localparam int PoolWords = POOL_DEPTH << WORD_W;
  localparam int PoolAddressW = POOL_W + WORD_W;
  localparam int GroupW = STAB_BEATS * BEAT_W;

  typedef logic [PACKET_BEATS-1:0][BEAT_W-1:0] packet_bits_t;
  typedef logic [PACKET_BEATS-1:0][BEAT_W-1:0][ROW_W-1:0] packet_rows_t;
  typedef logic [PACKET_BEATS-1:0][BEAT_W-1:0][KIDX_W-1:0] packet_ks_t;

  // ===========================================================================
  // Packet position tables
  // ===========================================================================

  function automatic int group_word(int beat);
    return (beat < STAB_BEATS) ? beat : beat - STAB_BEATS;
  endfunction

  function automatic packet_bits_t position_exists();
    packet_bits_t table_value = '0;
    for (int beat = 0; beat < PACKET_BEATS; beat++) begin
      for (int bit_index = 0; bit_index < BEAT_W; bit_index++) begin
        table_value[beat][bit_index] = (group_word(beat) * BEAT_W + bit_index) < STAB_MAX;
      end
    end
    return table_value;
  endfunction

  function automatic packet_rows_t position_rows();
    packet_rows_t table_value = '0;
    for (int beat = 0; beat < PACKET_BEATS; beat++) begin
      for (int bit_index = 0; bit_index < BEAT_W; bit_index++) begin
        int position = group_word(beat) * BEAT_W + bit_index;
        if (position < STAB_MAX) begin
          table_value[beat][bit_index] = (beat < STAB_BEATS) ? X_ROW_OF_POS[position] :
              Z_ROW_OF_POS[position];
        end
      end
    end
    return table_value;
  endfunction

  function automatic packet_ks_t position_ks();
    packet_ks_t table_value = '0;
    for (int beat = 0; beat < PACKET_BEATS; beat++) begin
      for (int bit_index = 0; bit_index < BEAT_W; bit_index++) begin
        int position = group_word(beat) * BEAT_W + bit_index;
        if (position < STAB_MAX) begin
          table_value[beat][bit_index] = (beat < STAB_BEATS) ? X_K_OF_POS[position] :
              Z_K_OF_POS[position];
        end
      end
    end
    return table_value;
  endfunction

  localparam packet_bits_t PositionExists = position_exists();
  localparam packet_rows_t PositionRow = position_rows();
  localparam packet_ks_t PositionK = position_ks();

  // ===========================================================================
  // Event stage
  // ===========================================================================
  logic              stage_valid;
  logic [WORD_W-1:0] stage_index;
  logic [BEAT_W-1:0] stage_data;
  logic              stage_store;
  logic              stage_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      stage_store <= 1'b0;
      stage_clear <= 1'b0;
    end else begin
      stage_valid <= beat_fire && (beat_count < BEAT_COUNT_W'(PACKET_BEATS));
      stage_store <= store_now;
      stage_clear <= accept_now && packet_final;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_fire) begin
      stage_index <= WORD_W'(beat_count);
      stage_data  <= beat_data;
    end
  end

  // Presence and reference-valid mask of the beat
  packet_bits_t              valid_words;
  cq_graph_e                 stage_graph;
  logic         [BEAT_W-1:0] present;
  logic         [BEAT_W-1:0] raw_present;
  logic         [BEAT_W-1:0] transition_mask;
  logic         [BEAT_W-1:0] event_word;
  packet_bits_t              staging;
  packet_bits_t              reference;

  assign valid_words = packet_bits_t'({GroupW'(valid_mask[GRAPH_Z]), GroupW'(valid_mask[GRAPH_X])});
  assign stage_graph = (stage_index < WORD_W'(STAB_BEATS)) ? GRAPH_X : GRAPH_Z;

  always_comb begin
    for (int bit_index = 0; bit_index < BEAT_W; bit_index++) begin
      present[bit_index] = PositionExists[stage_index][bit_index] && stab_present(
        stage_graph,
        round_distance,
        PositionRow[stage_index][bit_index],
        PositionK[stage_index][bit_index]
      );
    end
  end

  assign raw_present     = stage_data & present;
  assign transition_mask = packet_transition ? valid_words[stage_index] : '1;
  assign event_word      = (stage_data ^ reference[stage_index]) & present & transition_mask;

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      staging[stage_index] <= raw_present;
    end
  end

  // A stored round hands its raw bits to the reference as its last beat
  // leaves this stage, which is before the next first beat arrives here.
  always_ff @(posedge clk) begin
    if (!rst_n || stage_clear) begin
      reference <= '0;
    end else if (stage_store) begin
      for (int beat = 0; beat < PACKET_BEATS; beat++) begin
        reference[beat] <= (WORD_W'(beat) == stage_index) ? raw_present : staging[beat];
      end
    end
  end

  // ===========================================================================
  // Event pool
  // ===========================================================================
  logic                    pool_write_enable;
  logic [PoolAddressW-1:0] pool_write_address;
  logic [      BEAT_W-1:0] pool_write_data;
  logic [PoolAddressW-1:0] pool_read_address;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_write_enable <= 1'b0;
    end else begin
      pool_write_enable <= stage_valid && !packet_drop;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid) begin
      pool_write_address <= {packet_slot, stage_index};
      pool_write_data    <= event_word;
    end
  end

  // Slots are padded to a power of two in words so the read address needs
  // no arithmetic in front of the RAM. Upper word bits are never used.
  assign pool_read_address = {read_slot, read_word};

  cq_sram_2p #(
      .WORDS(PoolWords),
      .WIDTH(BEAT_W)
  ) u_pool (
      .clk              (clk),
      .next_read_enable (1'b0),
      .next_read_address('0),
      .read_enable      (read_enable),
      .read_address     (pool_read_address),
      .read_data        (read_data),
      .write_enable     (pool_write_enable),
      .write_address    (pool_write_address),
      .write_data       (pool_write_data)
  );

endmodule
