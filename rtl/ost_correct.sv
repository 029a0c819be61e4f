module ost_correct #(
    parameter int unsigned LANES  = ost_pkg::LANES,
    parameter int unsigned CODE_W = ost_pkg::CODE_W
) (
    input logic clk,
    input logic rst_n,

    ost_word_if.sink word,
    ost_map_if.sink map,
    ost_lane_read_if.correct lane_read,

    output logic out_valid,
    output logic [LANES-1:0][ost_pkg::ENTRY_W-1:0] out_sample,
    output logic out_marker,
    output logic [ost_pkg::GEN_W-1:0] out_generation,
    output logic [LANES-1:0] out_overrange
);

  localparam int unsigned TABLES = LANES + 1;
  localparam int unsigned TABLE_W = $clog2(TABLES);
  localparam int unsigned LANE_W = $clog2(LANES);
  localparam int unsigned ENTRY_W = ost_pkg::ENTRY_W;
  localparam int unsigned DATA_W = 2 * ENTRY_W;
  localparam int unsigned GEN_W = ost_pkg::GEN_W;

  logic [LANES-1:0][LANE_W-1:0] slot_lane;

  logic s3_valid;
  logic s3_marker;
  logic [GEN_W-1:0] s3_generation;
  logic [LANES-1:0][TABLE_W-1:0] s3_table;
  logic [LANES-1:0] s3_half;
  logic [LANES-1:0] s3_overrange;

  logic s4_valid;
  logic s4_marker;
  logic [GEN_W-1:0] s4_generation;
  logic [LANES-1:0][TABLE_W-1:0] s4_table;
  logic [LANES-1:0] s4_half;
  logic [LANES-1:0] s4_overrange;

  logic [LANES-1:0][DATA_W-1:0] slot_word;
  logic [LANES-1:0][ENTRY_W-1:0] slot_entry;

  logic s5_valid;
  logic s5_marker;
  logic [GEN_W-1:0] s5_generation;
  logic [LANES-1:0][ENTRY_W-1:0] s5_sample;
  logic [LANES-1:0] s5_overrange;

  logic out_valid_q;

  assign slot_lane = word.slot_lane;

  // stage 3, table addresses by the inverse map
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_read.enable <= '0;
    end else begin
      lane_read.enable <= {TABLES{word.valid}} & map.table_live;
    end
  end

  always_ff @(posedge clk) begin
    for (int table_index = 0; table_index < TABLES; table_index++) begin
      if (word.valid && map.table_live[table_index]) begin
        lane_read.addr[table_index] <= word.code[map.lane_of_table[table_index]][CODE_W-1:1];
      end
    end
  end

  // stage 3, table and entry half of each slot
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid  <= 1'b0;
      s3_marker <= 1'b0;
    end else begin
      s3_valid  <= word.valid;
      s3_marker <= word.marker;
    end
  end

  always_ff @(posedge clk) begin
    if (word.valid) begin
      s3_generation <= map.generation;
      for (int slot = 0; slot < LANES; slot++) begin
        s3_table[slot] <= map.table_of_lane[slot_lane[slot]];
        s3_half[slot] <= word.code[slot_lane[slot]][0];
        s3_overrange[slot] <= word.overrange[slot_lane[slot]];
      end
    end
  end

  // stage 4, table read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s4_valid  <= 1'b0;
      s4_marker <= 1'b0;
    end else begin
      s4_valid  <= s3_valid;
      s4_marker <= s3_marker;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      s4_generation <= s3_generation;
      s4_table <= s3_table;
      s4_half <= s3_half;
      s4_overrange <= s3_overrange;
    end
  end

  // stage 5, data crossbar
  always_comb begin
    for (int slot = 0; slot < LANES; slot++) begin
      slot_word[slot] = '0;
      for (int table_index = 0; table_index < TABLES; table_index++) begin
        slot_word[slot] |= {DATA_W{s4_table[slot] == TABLE_W'(table_index)}} &
            lane_read.data[table_index];
      end
      slot_entry[slot] = s4_half[slot] ? slot_word[slot][DATA_W-1:ENTRY_W] :
          slot_word[slot][ENTRY_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s5_valid  <= 1'b0;
      s5_marker <= 1'b0;
    end else begin
      s5_valid  <= s4_valid;
      s5_marker <= s4_marker;
    end
  end

  always_ff @(posedge clk) begin
    if (s4_valid) begin
      s5_generation <= s4_generation;
      s5_sample <= slot_entry;
      s5_overrange <= s4_overrange;
    end
  end

  // stage 6, held between valid words
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_sample <= '0;
      out_marker <= 1'b0;
      out_generation <= '0;
      out_overrange <= '0;
    end else begin
      out_valid_q <= s5_valid;
      if (s5_valid) begin
        out_sample <= s5_sample;
        out_marker <= s5_marker;
        out_generation <= s5_generation;
        out_overrange <= s5_overrange;
      end
    end
  end

  // gated so that the valid is low in the first cycle of rst_n too, before the synchronous
  // reset of out_valid_q takes effect
  assign out_valid = out_valid_q && rst_n;

endmodule
