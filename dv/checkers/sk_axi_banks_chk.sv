module sk_axi_banks_chk #(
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
    bq_push,
    bq_pop,
    bq_in_ptr_q,
    bq_out_ptr_q,
    bq_live_q,
    bq_mask_q,
    bq_banks
);

  `include "sk_params.vh"

  localparam SLOTS = AQ_DEPTH + 1;
  localparam SLOT_W = $clog2(SLOTS);

  input logic clk;
  input logic rst_n;
  input logic bq_push;
  input logic bq_pop;
  input logic [SLOT_W-1:0] bq_in_ptr_q;
  input logic [SLOT_W-1:0] bq_out_ptr_q;
  input logic [SLOTS-1:0] bq_live_q;
  input logic [SLOTS*BANKS-1:0] bq_mask_q;
  input logic [BANKS-1:0] bq_banks;

  // a burst is taken only into a free slot and sequenced only from a live one
  a_push_free :
  assert property (@(posedge clk) disable iff (!rst_n) bq_push |-> !bq_live_q[bq_in_ptr_q]);
  a_pop_live :
  assert property (@(posedge clk) disable iff (!rst_n) bq_pop |-> bq_live_q[bq_out_ptr_q]);
  a_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) bq_in_ptr_q < SLOTS && bq_out_ptr_q < SLOTS);

  // a free slot holds no bank
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      if (rst_n && !bq_live_q[s]) a_free_empty : assert (bq_mask_q[s*BANKS+:BANKS] == '0);
    end
  end

  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) &bq_live_q);
  c_push_pop :
  cover property (@(posedge clk) disable iff (!rst_n) bq_push && bq_pop);
  c_all_banks :
  cover property (@(posedge clk) disable iff (!rst_n) &bq_banks);

endmodule

// encoder-stage shadow of the write stream against the stage's own count
module sk_axi_wr_banks_chk #(
    parameter BANKS  = 16,
    parameter STRB_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] ef_count,
    input logic eb_head_valid_q,
    input logic eb_next_valid_q,
    input logic [BANKS-1:0] eb_head_q,
    input logic [BANKS-1:0] eb_next_q,
    input logic wr_beat,
    input logic wr_busy_q,
    input logic [STRB_W-1:0] wm_strb_q
);

  a_shadow_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      ef_count == 2'(eb_head_valid_q) + 2'(eb_next_valid_q) && (eb_head_valid_q || !eb_next_valid_q));
  a_shadow_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) (eb_head_valid_q |-> $onehot(
      eb_head_q
  )) and(eb_next_valid_q |-> $onehot(
      eb_next_q
  )));

  // w assembly never holds a finished word
  a_beat_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) wr_beat |-> ef_count < 2'd2);
  a_assembly_mid_burst :
  assert property (@(posedge clk) disable iff (!rst_n) wm_strb_q != '0 |-> wr_busy_q);

endmodule

bind sk_axi_banks sk_axi_banks_chk #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .bq_push     (bq_push),
    .bq_pop      (bq_pop),
    .bq_in_ptr_q (bq_in_ptr_q),
    .bq_out_ptr_q(bq_out_ptr_q),
    .bq_live_q   (bq_live_q),
    .bq_mask_q   (bq_mask_q),
    .bq_banks    (bq_banks)
);

bind sk_axi_wr sk_axi_wr_banks_chk #(
    .BANKS (BANKS),
    .STRB_W(STRB_W)
) u_banks_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ef_count       (ef_count),
    .eb_head_valid_q(eb_head_valid_q),
    .eb_next_valid_q(eb_next_valid_q),
    .eb_head_q      (eb_head_q),
    .eb_next_q      (eb_next_q),
    .wr_beat        (wr_beat),
    .wr_busy_q      (wr_busy_q),
    .wm_strb_q      (wm_strb_q)
);
