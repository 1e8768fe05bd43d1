module sk_xbar #(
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
    xb_req,
    xb_head,
    xb_gnt,
    xb_acc_valid,
    xb_acc_bank,
    xb_acc_we,
    xb_acc_row,
    xb_acc_code,
    xb_acc_tag,
    xb_weight,
    scrub_urgent,
    bk_in_valid,
    bk_in_we,
    bk_in_row,
    bk_in_code,
    bk_in_src,
    bk_in_tag,
    bk_out_valid,
    bk_out_src,
    bk_out_tag,
    bk_out_code,
    bk_out_row,
    ln_valid,
    ln_code,
    ln_fold,
    ln_tag,
    ln_chk_valid,
    ln_chk_code,
    ln_chk_fold
);

  `include "sk_params.vh"
  `include "sk_hash.vh"

  localparam WT_W = 4;

  input clk;
  input rst_n;

  // requesters
  input [NREQ*BANKS-1:0] xb_req;
  input [STREAMS*BANKS-1:0] xb_head;
  output [NREQ*BANKS-1:0] xb_gnt;
  input [NREQ-1:0] xb_acc_valid;
  input [NREQ*BANK_W-1:0] xb_acc_bank;
  input [NREQ-1:0] xb_acc_we;
  input [NREQ*ROW_W-1:0] xb_acc_row;
  input [NREQ*STORED_W-1:0] xb_acc_code;
  input [NREQ*TAG_W-1:0] xb_acc_tag;

  // arbiter settings
  input [NREQ*WT_W-1:0] xb_weight;
  input scrub_urgent;

  // bank inputs, registered in the bank
  output [BANKS-1:0] bk_in_valid;
  output [BANKS-1:0] bk_in_we;
  output [BANKS*ROW_W-1:0] bk_in_row;
  output [BANKS*STORED_W-1:0] bk_in_code;
  output [BANKS*REQ_W-1:0] bk_in_src;
  output [BANKS*TAG_W-1:0] bk_in_tag;

  // bank output registers
  input [BANKS-1:0] bk_out_valid;
  input [BANKS*REQ_W-1:0] bk_out_src;
  input [BANKS*TAG_W-1:0] bk_out_tag;
  input [BANKS*STORED_W-1:0] bk_out_code;
  input [BANKS*ROW_W-1:0] bk_out_row;

  // lane inputs
  output [LANES-1:0] ln_valid;
  output [LANES*STORED_W-1:0] ln_code;
  output [LANES*WORD_W-1:0] ln_fold;
  output [LANES*TAG_W-1:0] ln_tag;

  // checker decoder inputs, a register set of their own
  output [LANES-1:0] ln_chk_valid;
  output [LANES*STORED_W-1:0] ln_chk_code;
  output [LANES*WORD_W-1:0] ln_chk_fold;

  integer b;
  integer r;
  integer l;
  genvar gb;

  wire [    BANKS*NREQ-1:0] bank_req;
  wire [    BANKS*NREQ-1:0] bank_head;
  wire [    BANKS*NREQ-1:0] bank_gnt;
  reg  [         BANKS-1:0] bank_acc;
  reg  [    NREQ*BANKS-1:0] gnt_flat;

  reg  [         BANKS-1:0] in_we;
  reg  [   BANKS*ROW_W-1:0] in_row;
  reg  [BANKS*STORED_W-1:0] in_code;
  reg  [   BANKS*REQ_W-1:0] in_src;
  reg  [   BANKS*TAG_W-1:0] in_tag;

  reg  [         LANES-1:0] ln_valid_d;
  reg  [LANES*STORED_W-1:0] ln_code_d;
  reg  [  LANES*WORD_W-1:0] ln_fold_d;
  reg  [   LANES*TAG_W-1:0] ln_tag_d;
  reg  [         LANES-1:0] ln_valid_q;
  reg  [LANES*STORED_W-1:0] ln_code_q;
  reg  [  LANES*WORD_W-1:0] ln_fold_q;
  reg  [   LANES*TAG_W-1:0] ln_tag_q;

  // kept apart from the primary set so that one flop fault reaches one decoder copy only
  (* keep = "true" *)reg  [         LANES-1:0] ln_chk_valid_q;
  (* keep = "true" *)reg  [LANES*STORED_W-1:0] ln_chk_code_q;
  (* keep = "true" *)reg  [  LANES*WORD_W-1:0] ln_chk_fold_q;

  // per-bank arbiters
  generate
    for (gb = 0; gb < BANKS; gb = gb + 1) begin : g_bank
      genvar gr;
      for (gr = 0; gr < NREQ; gr = gr + 1) begin : g_req
        assign bank_req[gb*NREQ+gr] = xb_req[gr*BANKS+gb];
        if (gr < STREAMS) begin : g_port
          assign bank_head[gb*NREQ+gr] = xb_head[gr*BANKS+gb];
        end else begin : g_engine
          // the rmw engine and the scrubber always count as head requesters
          assign bank_head[gb*NREQ+gr] = 1'b1;
        end
      end

      sk_xbar_wrr #(
          .DATA_W(DATA_W),
          .ECC_T (ECC_T),
          .GF_M  (GF_M),
          .BANKS (BANKS),
          .ROWS  (ROWS),
          .PORTS (PORTS),
          .ID_W  (ID_W),
          .ADDR_W(ADDR_W)
      ) u_wrr (
          .clk       (clk),
          .rst_n     (rst_n),
          .wrr_req   (bank_req[gb*NREQ+:NREQ]),
          .wrr_head  (bank_head[gb*NREQ+:NREQ]),
          .wrr_weight(xb_weight),
          .wrr_urgent(scrub_urgent),
          .wrr_acc   (bank_acc[gb]),
          .wrr_gnt   (bank_gnt[gb*NREQ+:NREQ])
      );
    end
  endgenerate

  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      for (r = 0; r < NREQ; r = r + 1) begin
        gnt_flat[r*BANKS+b] = bank_gnt[b*NREQ+r];
      end
    end
  end

  assign xb_gnt = gnt_flat;

  // accept steering: the registered grant selects the input mux
  always @* begin
    for (b = 0; b < BANKS; b = b + 1) begin
      bank_acc[b] = 1'b0;
      in_we[b] = 1'b0;
      in_row[b*ROW_W+:ROW_W] = {ROW_W{1'b0}};
      in_code[b*STORED_W+:STORED_W] = {STORED_W{1'b0}};
      in_src[b*REQ_W+:REQ_W] = {REQ_W{1'b0}};
      in_tag[b*TAG_W+:TAG_W] = {TAG_W{1'b0}};
      for (r = 0; r < NREQ; r = r + 1) begin
        if (bank_gnt[b*NREQ+r]) begin
          bank_acc[b] = bank_acc[b] |
              (xb_acc_valid[r] & (xb_acc_bank[r*BANK_W+:BANK_W] == b[BANK_W-1:0]));
          in_we[b] = in_we[b] | xb_acc_we[r];
          in_row[b*ROW_W+:ROW_W] = in_row[b*ROW_W+:ROW_W] | xb_acc_row[r*ROW_W+:ROW_W];
          in_code[b*STORED_W+:STORED_W] = in_code[b*STORED_W+:STORED_W] |
              xb_acc_code[r*STORED_W+:STORED_W];
          in_src[b*REQ_W+:REQ_W] = in_src[b*REQ_W+:REQ_W] | r[REQ_W-1:0];
          in_tag[b*TAG_W+:TAG_W] = in_tag[b*TAG_W+:TAG_W] | xb_acc_tag[r*TAG_W+:TAG_W];
        end
      end
    end
  end

  assign bk_in_valid = bank_acc;
  assign bk_in_we    = in_we & bank_acc;
  assign bk_in_row   = in_row;
  assign bk_in_code  = in_code;
  assign bk_in_src   = in_src;
  assign bk_in_tag   = in_tag;

  // return network into the lanes
  always @* begin
    for (l = 0; l < LANES; l = l + 1) begin
      ln_valid_d[l] = 1'b0;
      ln_code_d[l*STORED_W+:STORED_W] = {STORED_W{1'b0}};
      ln_fold_d[l*WORD_W+:WORD_W] = {WORD_W{1'b0}};
      ln_tag_d[l*TAG_W+:TAG_W] = {TAG_W{1'b0}};
      for (b = 0; b < BANKS; b = b + 1) begin
        if (bk_out_valid[b] && bk_out_src[b*REQ_W+:REQ_W] == sk_lane_req(l)) begin
          ln_valid_d[l] = 1'b1;
          ln_code_d[l*STORED_W+:STORED_W] = ln_code_d[l*STORED_W+:STORED_W] |
              bk_out_code[b*STORED_W+:STORED_W];
          ln_fold_d[l*WORD_W+:WORD_W] = ln_fold_d[l*WORD_W+:WORD_W] |
              {bk_out_row[b*ROW_W+:ROW_W], b[BANK_W-1:0]};
          ln_tag_d[l*TAG_W+:TAG_W] = ln_tag_d[l*TAG_W+:TAG_W] | bk_out_tag[b*TAG_W+:TAG_W];
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ln_valid_q     <= {LANES{1'b0}};
      ln_chk_valid_q <= {LANES{1'b0}};
    end else begin
      ln_valid_q     <= ln_valid_d;
      ln_chk_valid_q <= ln_valid_d;
    end
  end

  // lane payload, no reset
  always @(posedge clk) begin
    ln_code_q     <= ln_code_d;
    ln_fold_q     <= ln_fold_d;
    ln_tag_q      <= ln_tag_d;
    ln_chk_code_q <= ln_code_d;
    ln_chk_fold_q <= ln_fold_d;
  end

  assign ln_valid = ln_valid_q;
  assign ln_code  = ln_code_q;
  assign ln_fold  = ln_fold_q;
  assign ln_tag   = ln_tag_q;

  assign ln_chk_valid = ln_chk_valid_q;
  assign ln_chk_code  = ln_chk_code_q;
  assign ln_chk_fold  = ln_chk_fold_q;

endmodule
