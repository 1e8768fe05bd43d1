// The specification leaves the cycle and order of bank accesses free, and the model needs them to
// place injection triggers and the error log's order, so it takes them from the injection unit's
// inputs. What fires, and every value that follows, is the model's own.
module sk_model_mon #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    parameter ID_W   = 6,
    parameter ADDR_W = 32
) (
    clk,
    rst_n,
    bk_in_valid,
    bk_in_src,
    bk_in_row,
    bk_out_valid,
    bk_out_src,
    bk_out_row,
    inj_valid,
    inj_ready,
    inj_word,
    inj_mask
);

  `include "sk_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [BANKS-1:0] bk_in_valid;
  input logic [BANKS*REQ_W-1:0] bk_in_src;
  input logic [BANKS*ROW_W-1:0] bk_in_row;
  input logic [BANKS-1:0] bk_out_valid;
  input logic [BANKS*REQ_W-1:0] bk_out_src;
  input logic [BANKS*ROW_W-1:0] bk_out_row;
  input logic inj_valid;
  input logic inj_ready;
  input logic [WORD_W-1:0] inj_word;
  input logic [STORED_W-1:0] inj_mask;

  initial tb.u_model.inj_mon = 1'b1;

  // sampled mid-cycle, so the model takes a cycle's accesses at its closing edge before the
  // port and register events of that edge
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      tb.u_model.mon_begin(tb.cycle);
      for (int b = 0; b < BANKS; b++) begin
        if (bk_in_valid[b] === 1'b1)
          tb.u_model.mon_access(b, int'(bk_in_src[b*REQ_W+:REQ_W]), int'(bk_in_row[b*ROW_W+:ROW_W]));
        if (bk_out_valid[b] === 1'b1)
          tb.u_model.mon_output(b, int'(bk_out_src[b*REQ_W+:REQ_W]),
                                int'(bk_out_row[b*ROW_W+:ROW_W]));
      end
      if (inj_valid === 1'b1 && inj_ready === 1'b1) tb.u_model.mon_take(longint'(inj_word), inj_mask);
    end
  end

endmodule

bind sk_inject sk_model_mon #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_model_mon (
    .clk         (clk),
    .rst_n       (rst_n),
    .bk_in_valid (bk_in_valid),
    .bk_in_src   (bk_in_src),
    .bk_in_row   (bk_in_row),
    .bk_out_valid(bk_out_valid),
    .bk_out_src  (bk_out_src),
    .bk_out_row  (bk_out_row),
    .inj_valid   (inj_valid),
    .inj_ready   (inj_ready),
    .inj_word    (inj_word),
    .inj_mask    (inj_mask)
);

// the read-modify-write engine's and the scrubber's accesses, with their direction and the
// repair and exit-pass marks of their tags, which the injection unit's inputs do not carry, and
// the lane input registers, whose cycle places a decoder-fault event and whose tag tells a
// repair's copy read and an exit-pass read
module sk_model_mon_xbar #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    parameter ID_W   = 6,
    parameter ADDR_W = 32
) (
    clk,
    rst_n,
    bk_in_valid,
    bk_in_we,
    bk_in_src,
    bk_in_row,
    bk_in_tag,
    ln_valid,
    ln_fold,
    ln_tag
);

  `include "sk_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [BANKS-1:0] bk_in_valid;
  input logic [BANKS-1:0] bk_in_we;
  input logic [BANKS*REQ_W-1:0] bk_in_src;
  input logic [BANKS*ROW_W-1:0] bk_in_row;
  input logic [BANKS*TAG_W-1:0] bk_in_tag;
  input logic [LANES-1:0] ln_valid;
  input logic [LANES*WORD_W-1:0] ln_fold;
  input logic [LANES*TAG_W-1:0] ln_tag;

  always @(negedge clk) begin
    if (rst_n === 1'b1)
      for (int l = 0; l < LANES; l++)
      if (ln_valid[l] === 1'b1)
        tb.u_model.mon_lane(tb.cycle, l, longint'(ln_fold[l*WORD_W+:WORD_W]),
                            {ln_tag[l*TAG_W+TAG_REPAIR] === 1'b1, ln_tag[l*TAG_W] === 1'b1});
  end

  // patrol reads: the scrubber's reads with tag 0, exit-pass reads carrying tag 1
  initial tb.u_model.ch_mon = 1'b1;

  always @(negedge clk) begin
    if (rst_n === 1'b1)
      for (int b = 0; b < BANKS; b++)
      if (bk_in_valid[b] === 1'b1 && int'(bk_in_src[b*REQ_W+:REQ_W]) == 2 * PORTS + 1 &&
          bk_in_we[b] === 1'b0 && bk_in_tag[b*TAG_W] === 1'b0)
        tb.u_model.ch_mon_scrub(tb.cycle, b);
  end

  always @(negedge clk) begin
    if (rst_n === 1'b1)
      for (int b = 0; b < BANKS; b++)
      if (bk_in_valid[b] === 1'b1 && int'(bk_in_src[b*REQ_W+:REQ_W]) == 2 * PORTS)
        tb.u_model.mon_rmw(tb.cycle, b, int'(bk_in_row[b*ROW_W+:ROW_W]), bk_in_we[b] === 1'b1,
                           bk_in_tag[b*TAG_W+TAG_REPAIR] === 1'b1,
                           int'(bk_in_tag[b*TAG_W+TAG_SPARE+:TAG_SPARE_W]));
  end

  always @(negedge clk) begin
    if (rst_n === 1'b1)
      for (int b = 0; b < BANKS; b++)
      if (bk_in_valid[b] === 1'b1 && int'(bk_in_src[b*REQ_W+:REQ_W]) == 2 * PORTS + 1)
        tb.u_model.mon_scrub(tb.cycle, b, int'(bk_in_row[b*ROW_W+:ROW_W]), bk_in_we[b] === 1'b1,
                             bk_in_tag[b*TAG_W] === 1'b1);
  end

endmodule

bind sk_xbar sk_model_mon_xbar #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_model_mon (
    .clk        (clk),
    .rst_n      (rst_n),
    .bk_in_valid(bk_in_valid),
    .bk_in_we   (bk_in_we),
    .bk_in_src  (bk_in_src),
    .bk_in_row  (bk_in_row),
    .bk_in_tag  (bk_in_tag),
    .ln_valid   (ln_valid),
    .ln_fold    (ln_fold),
    .ln_tag     (ln_tag)
);

// words taken by the read-modify-write intake, by source, so that the engine's accesses of a word
// belong to the entry that took it last; repairs handed from the repair unit
module sk_model_mon_rmw #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    parameter ID_W   = 6,
    parameter ADDR_W = 32
) (
    clk,
    rst_n,
    in_port_valid,
    in_port_ready,
    in_port_word,
    in_scrub_valid,
    in_scrub_ready,
    in_scrub_word,
    in_inj_valid,
    in_inj_ready,
    in_inj_word,
    in_rep_valid,
    in_rep_ready,
    in_rep_word,
    in_rep_bank,
    in_rep_spare
);

  `include "sk_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [PORTS-1:0] in_port_valid;
  input logic [PORTS-1:0] in_port_ready;
  input logic [PORTS*WORD_W-1:0] in_port_word;
  input logic in_scrub_valid;
  input logic in_scrub_ready;
  input logic [WORD_W-1:0] in_scrub_word;
  input logic in_inj_valid;
  input logic in_inj_ready;
  input logic [WORD_W-1:0] in_inj_word;
  input logic in_rep_valid;
  input logic in_rep_ready;
  input logic [WORD_W-1:0] in_rep_word;
  input logic [BANK_W-1:0] in_rep_bank;
  input logic [TAG_SPARE_W-1:0] in_rep_spare;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && in_rep_valid === 1'b1 && in_rep_ready === 1'b1)
      tb.u_model.mon_handoff(tb.cycle, longint'(in_rep_word), int'(in_rep_bank), int'(in_rep_spare));
  end

  // a port's ready is registered, so its handshake comes in the cycle after the allocation, still
  // before the entry's first access
  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      for (int p = 0; p < PORTS; p++)
      if (in_port_valid[p] === 1'b1 && in_port_ready[p] === 1'b1)
        tb.u_model.mon_alloc(tb.cycle, 0, p, longint'(in_port_word[p*WORD_W+:WORD_W]));
      if (in_scrub_valid === 1'b1 && in_scrub_ready === 1'b1)
        tb.u_model.mon_alloc(tb.cycle, 1, -1, longint'(in_scrub_word));
      if (in_inj_valid === 1'b1 && in_inj_ready === 1'b1)
        tb.u_model.mon_alloc(tb.cycle, 2, -1, longint'(in_inj_word));
      if (in_rep_valid === 1'b1 && in_rep_ready === 1'b1)
        tb.u_model.mon_alloc(tb.cycle, 3, -1, longint'(in_rep_word));
    end
  end

endmodule

bind sk_rmw sk_model_mon_rmw #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_model_mon_rmw (
    .clk           (clk),
    .rst_n         (rst_n),
    .in_port_valid (in_port_valid),
    .in_port_ready (in_port_ready),
    .in_port_word  (in_port_word),
    .in_scrub_valid(in_scrub_valid),
    .in_scrub_ready(in_scrub_ready),
    .in_scrub_word (in_scrub_word),
    .in_inj_valid  (in_inj_valid),
    .in_inj_ready  (in_inj_ready),
    .in_inj_word   (in_inj_word),
    .in_rep_valid  (in_rep_valid),
    .in_rep_ready  (in_rep_ready),
    .in_rep_word   (in_rep_word),
    .in_rep_bank   (in_rep_bank),
    .in_rep_spare  (in_rep_spare)
);

// repairs the engine retires, for a retirement without a write
module sk_model_mon_repair (
    clk,
    rst_n,
    rp_done_valid
);

  input logic clk;
  input logic rst_n;
  input logic rp_done_valid;

  always @(negedge clk) begin
    if (rst_n === 1'b1 && rp_done_valid === 1'b1) tb.u_model.mon_repair_done(tb.cycle);
  end

endmodule

bind sk_repair sk_model_mon_repair u_model_mon_repair (
    .clk          (clk),
    .rst_n        (rst_n),
    .rp_done_valid(rp_done_valid)
);
