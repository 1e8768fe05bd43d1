module sk_axi_addr #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ID_W   = 6,
    /* verilator lint_on UNUSEDPARAM */
    parameter ADDR_W = 32
) (
    chk_addr,
    chk_len,
    chk_size,
    chk_burst,
    chk_kind,
    beat_addr,
    beat_wrap_len,
    beat_size,
    beat_burst,
    beat_word,
    beat_next_addr,
    beat_next_same,
    beat_lanes
);

  `include "sk_params.vh"

  localparam PAGE_W = 12;
  localparam CUBE_AW = WORD_W + BYTE_OFF_W;
  // sequencer address width: the cube, and at least one 4 KiB page
  localparam SEQ_AW = (CUBE_AW > PAGE_W) ? CUBE_AW : PAGE_W;
  localparam SPAN_W = 16;
  localparam [SPAN_W-1:0] PAGE_LAST = 4095;
  localparam [2:0] MAX_SIZE = BYTE_OFF_W[2:0];

  // burst check on an address-channel payload
  input [ADDR_W-1:0] chk_addr;
  input [7:0] chk_len;
  input [2:0] chk_size;
  input [1:0] chk_burst;
  output reg [1:0] chk_kind;

  // current beat of a burst
  input [SEQ_AW-1:0] beat_addr;
  input [3:0] beat_wrap_len;
  input [2:0] beat_size;
  input [1:0] beat_burst;
  output [WORD_W-1:0] beat_word;
  output [SEQ_AW-1:0] beat_next_addr;
  output beat_next_same;
  output [STRB_W-1:0] beat_lanes;

  // burst check
  wire [PAGE_W-1:0] chk_size_mask = ~({PAGE_W{1'b1}} << chk_size);
  wire [SPAN_W-1:0] chk_page_start = {
    {(SPAN_W - PAGE_W) {1'b0}}, chk_addr[PAGE_W-1:0] & ~chk_size_mask
  };
  wire [SPAN_W-1:0] chk_span = {{(SPAN_W - 8) {1'b0}}, chk_len} << chk_size;
  wire chk_outside = (chk_addr >> CUBE_AW) != {ADDR_W{1'b0}};
  wire chk_size_bad = chk_size > MAX_SIZE;
  wire chk_wrap_len_ok = (chk_len == 8'd1) | (chk_len == 8'd3) | (chk_len == 8'd7) | (chk_len == 8'd15);
  wire chk_wrap_bad = !chk_wrap_len_ok || ((chk_addr[PAGE_W-1:0] & chk_size_mask) != {PAGE_W{1'b0}});
  wire chk_fixed_bad = chk_len > 8'd15;
  wire chk_incr_bad = (chk_page_start + chk_span) > PAGE_LAST;
  reg chk_illegal;

  always @(*) begin
    case (chk_burst)
      BURST_FIXED: chk_illegal = chk_fixed_bad;
      BURST_INCR:  chk_illegal = chk_incr_bad;
      BURST_WRAP:  chk_illegal = chk_wrap_bad;
      default:     chk_illegal = 1'b1;
    endcase
    if (chk_outside) begin
      chk_kind = RESP_DECERR;
    end else if (chk_illegal || chk_size_bad) begin
      chk_kind = RESP_SLVERR;
    end else begin
      chk_kind = RESP_OKAY;
    end
  end

  // next beat address
  wire [PAGE_W-1:0] beat_low = beat_addr[PAGE_W-1:0];
  wire [PAGE_W-1:0] beat_size_mask = ~({PAGE_W{1'b1}} << beat_size);
  wire [PAGE_W-1:0] beat_step = {{(PAGE_W - 1) {1'b0}}, 1'b1} << beat_size;
  wire [PAGE_W-1:0] beat_incr = (beat_low & ~beat_size_mask) + beat_step;
  wire [PAGE_W-1:0] beat_wrap_mask = ({{(PAGE_W - 4) {1'b0}}, beat_wrap_len} << beat_size) | beat_size_mask;
  wire [PAGE_W-1:0] beat_wrap = (beat_low & ~beat_wrap_mask) | (beat_incr & beat_wrap_mask);
  reg [PAGE_W-1:0] beat_next_low;

  always @(*) begin
    case (beat_burst)
      BURST_FIXED: beat_next_low = beat_low;
      BURST_WRAP:  beat_next_low = beat_wrap;
      default:     beat_next_low = beat_incr;
    endcase
  end

  // a legal burst never leaves its 4 KiB page
  generate
    if (SEQ_AW > PAGE_W) begin : g_upper
      assign beat_next_addr = {beat_addr[SEQ_AW-1:PAGE_W], beat_next_low};
    end else begin : g_page
      assign beat_next_addr = beat_next_low;
    end
  endgenerate

  assign beat_word = beat_addr[BYTE_OFF_W+:WORD_W];

  // same word as the next beat, decided without the adder. An increment leaves the word only
  // after its last lane, and a wrap container of one word never leaves it.
  wire beat_word_end = (beat_addr[BYTE_OFF_W-1:0] | beat_size_mask[BYTE_OFF_W-1:0]) == {BYTE_OFF_W{1'b1}};
  wire beat_wrap_in_word = beat_wrap_mask[PAGE_W-1:BYTE_OFF_W] == {(PAGE_W - BYTE_OFF_W) {1'b0}};

  assign beat_next_same = (beat_burst == BURST_FIXED) || !beat_word_end
      || ((beat_burst == BURST_WRAP) && beat_wrap_in_word);

  // active byte lanes of a narrow or unaligned beat
  wire [BYTE_OFF_W-1:0] beat_off = beat_addr[BYTE_OFF_W-1:0];
  wire [BYTE_OFF_W-1:0] beat_off_mask = beat_size_mask[BYTE_OFF_W-1:0];

  wire [STRB_W-1:0] beat_from_off = {STRB_W{1'b1}} << beat_off;
  wire [STRB_W-1:0] beat_chunk;

  genvar lane;
  generate
    for (lane = 0; lane < STRB_W; lane = lane + 1) begin : g_lane
      localparam [BYTE_OFF_W-1:0] LANE_IDX = lane;
      assign beat_chunk[lane] = ((LANE_IDX ^ beat_off) & ~beat_off_mask) == {BYTE_OFF_W{1'b0}};
    end
  endgenerate

  assign beat_lanes = beat_from_off & beat_chunk;

endmodule
