module sk_xbar_fv #(
    parameter DATA_W  = 16,
    parameter ECC_T   = 2,
    parameter GF_M    = 5,
    parameter BANKS   = 4,
    parameter ROWS    = 4,
    parameter PORTS   = 1,
    parameter ID_W    = 2,
    parameter ADDR_W  = 8,
    parameter BANK_LAT = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [(2*PORTS+2)*BANKS-1:0] req,
    input logic [2*PORTS*BANKS-1:0] head,
    input logic [2*PORTS+2-1:0] acc_valid,
    input logic [(2*PORTS+2)*$clog2(BANKS)-1:0] acc_bank,
    input logic [2*PORTS+2-1:0] acc_we,
    input logic [(2*PORTS+2)*$clog2(ROWS)-1:0] acc_row,
    input logic [(2*PORTS+2)*(DATA_W+GF_M*ECC_T+1)-1:0] acc_code,
    input logic [(2*PORTS+2)*8-1:0] acc_tag,
    input logic [(2*PORTS+2)*4-1:0] weight,
    input logic scrub_urgent
);

  `include "sk_params.vh"

  logic [NREQ*BANKS-1:0] gnt;
  logic [BANKS-1:0] in_valid;
  logic [BANKS-1:0] in_we;
  logic [BANKS*ROW_W-1:0] in_row;
  logic [BANKS*STORED_W-1:0] in_code;
  logic [BANKS*REQ_W-1:0] in_src;
  logic [BANKS*TAG_W-1:0] in_tag;
  logic [LANES-1:0] ln_valid;
  logic [LANES*STORED_W-1:0] ln_code;
  logic [LANES*WORD_W-1:0] ln_fold;
  logic [LANES*TAG_W-1:0] ln_tag;
  logic [LANES-1:0] ln_chk_valid;
  logic [LANES*STORED_W-1:0] ln_chk_code;
  logic [LANES*WORD_W-1:0] ln_chk_fold;

  // banks as fixed-latency pipes that return what they took
  logic [BANK_LAT*BANKS-1:0] pipe_valid_q;
  logic [BANK_LAT*BANKS*REQ_W-1:0] pipe_src_q;
  logic [BANK_LAT*BANKS*TAG_W-1:0] pipe_tag_q;
  logic [BANK_LAT*BANKS*STORED_W-1:0] pipe_code_q;
  logic [BANK_LAT*BANKS*ROW_W-1:0] pipe_row_q;

  localparam OUT = (BANK_LAT - 1) * BANKS;

  sk_xbar #(
      .DATA_W(DATA_W),
      .ECC_T (ECC_T),
      .GF_M  (GF_M),
      .BANKS (BANKS),
      .ROWS  (ROWS),
      .PORTS (PORTS),
      .ID_W  (ID_W),
      .ADDR_W(ADDR_W)
  ) u_xbar (
      .clk         (clk),
      .rst_n       (rst_n),
      .xb_req      (req),
      .xb_head     (head),
      .xb_gnt      (gnt),
      .xb_acc_valid(acc_valid),
      .xb_acc_bank (acc_bank),
      .xb_acc_we   (acc_we),
      .xb_acc_row  (acc_row),
      .xb_acc_code (acc_code),
      .xb_acc_tag  (acc_tag),
      .xb_weight   (weight),
      .scrub_urgent(scrub_urgent),
      .bk_in_valid (in_valid),
      .bk_in_we    (in_we),
      .bk_in_row   (in_row),
      .bk_in_code  (in_code),
      .bk_in_src   (in_src),
      .bk_in_tag   (in_tag),
      .bk_out_valid(pipe_valid_q[OUT+:BANKS]),
      .bk_out_src  (pipe_src_q[OUT*REQ_W+:BANKS*REQ_W]),
      .bk_out_tag  (pipe_tag_q[OUT*TAG_W+:BANKS*TAG_W]),
      .bk_out_code (pipe_code_q[OUT*STORED_W+:BANKS*STORED_W]),
      .bk_out_row  (pipe_row_q[OUT*ROW_W+:BANKS*ROW_W]),
      .ln_valid    (ln_valid),
      .ln_code     (ln_code),
      .ln_fold     (ln_fold),
      .ln_tag      (ln_tag),
      .ln_chk_valid(ln_chk_valid),
      .ln_chk_code (ln_chk_code),
      .ln_chk_fold (ln_chk_fold)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_valid_q <= '0;
    end else begin
      pipe_valid_q <= {pipe_valid_q, in_valid};
    end
  end

  always_ff @(posedge clk) begin
    pipe_src_q  <= {pipe_src_q, in_src};
    pipe_tag_q  <= {pipe_tag_q, in_tag};
    pipe_code_q <= {pipe_code_q, in_code};
    pipe_row_q  <= {pipe_row_q, in_row};
  end

  // reset in the first cycle only
  logic fv_init = 1'b1;
  always_ff @(posedge clk) fv_init <= 1'b0;
  always_comb assume (rst_n == !fv_init);

  // last cycle's requests and returns
  logic [NREQ*BANKS-1:0] fv_req_q;
  logic fv_urgent_q;
  logic [LANES-1:0] fv_ret_q;
  logic [LANES*STORED_W-1:0] fv_ret_code_q;
  logic [LANES*WORD_W-1:0] fv_ret_fold_q;
  logic [LANES*TAG_W-1:0] fv_ret_tag_q;
  logic [LANES-1:0] fv_ret;
  logic [LANES*STORED_W-1:0] fv_ret_code;
  logic [LANES*WORD_W-1:0] fv_ret_fold;
  logic [LANES*TAG_W-1:0] fv_ret_tag;

  function automatic int fv_lane_req(input int lane);
    if (lane == LANE_RMW) return REQ_RMW;
    if (lane == LANE_SCRUB) return REQ_SCRUB;
    return lane;
  endfunction

  // expected lane input: the one bank that returns to the lane's requester
  always_comb begin
    fv_ret = '0;
    fv_ret_code = '0;
    fv_ret_fold = '0;
    fv_ret_tag = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (pipe_valid_q[OUT+b] &&
            int'(pipe_src_q[(OUT+b)*REQ_W+:REQ_W]) == fv_lane_req(l)) begin
          fv_ret[l] = 1'b1;
          fv_ret_code[l*STORED_W+:STORED_W] = pipe_code_q[(OUT+b)*STORED_W+:STORED_W];
          fv_ret_fold[l*WORD_W+:WORD_W] = {pipe_row_q[(OUT+b)*ROW_W+:ROW_W], BANK_W'(b)};
          fv_ret_tag[l*TAG_W+:TAG_W] = pipe_tag_q[(OUT+b)*TAG_W+:TAG_W];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fv_req_q <= '0;
      fv_urgent_q <= 1'b0;
      fv_ret_q <= '0;
    end else begin
      fv_req_q <= req;
      fv_urgent_q <= scrub_urgent;
      fv_ret_q <= fv_ret;
    end
  end

  always_ff @(posedge clk) begin
    fv_ret_code_q <= fv_ret_code;
    fv_ret_fold_q <= fv_ret_fold;
    fv_ret_tag_q <= fv_ret_tag;
  end

  always_comb begin
    if (rst_n) begin
      for (int b = 0; b < BANKS; b++) begin
        automatic int n_gnt = 0;
        automatic int n_take = 0;
        automatic int src = 0;
        for (int r = 0; r < NREQ; r++) begin
          if (gnt[r*BANKS+b]) n_gnt++;
          if (gnt[r*BANKS+b] && acc_valid[r] && acc_bank[r*BANK_W+:BANK_W] == b) begin
            n_take++;
            src = r;
          end
          // a grant answers last cycle's request
          if (gnt[r*BANKS+b]) assert (fv_req_q[r*BANKS+b]);
        end

        // one grant and one access per bank and cycle, from the granted requester that
        // accepted this bank, with that requester's fields
        assert (n_gnt <= 1);
        assert (in_valid[b] == (n_take != 0));
        if (in_valid[b]) begin
          assert (int'(in_src[b*REQ_W+:REQ_W]) == src);
          assert (in_we[b] == acc_we[src]);
          assert (in_row[b*ROW_W+:ROW_W] == acc_row[src*ROW_W+:ROW_W]);
          assert (in_code[b*STORED_W+:STORED_W] == acc_code[src*STORED_W+:STORED_W]);
          assert (in_tag[b*TAG_W+:TAG_W] == acc_tag[src*TAG_W+:TAG_W]);
        end

        // the scrubber's guaranteed slot
        if (fv_urgent_q && fv_req_q[REQ_SCRUB*BANKS+b]) assert (gnt[REQ_SCRUB*BANKS+b]);
      end

      // one bank access per requester and cycle
      for (int r = 0; r < NREQ; r++) begin
        automatic int n_in = 0;
        for (int b = 0; b < BANKS; b++) begin
          if (in_valid[b] && int'(in_src[b*REQ_W+:REQ_W]) == r) n_in++;
        end
        assert (n_in <= 1);
      end

      // every bank return reaches its requester's lane, one per lane and cycle
      for (int l = 0; l < LANES; l++) begin
        automatic int n_ret = 0;
        for (int b = 0; b < BANKS; b++) begin
          if (pipe_valid_q[OUT+b] && int'(pipe_src_q[(OUT+b)*REQ_W+:REQ_W]) == fv_lane_req(l))
            n_ret++;
        end
        assert (n_ret <= 1);
        assert (ln_valid[l] == fv_ret_q[l]);
        assert (ln_chk_valid[l] == fv_ret_q[l]);
        if (ln_valid[l]) begin
          assert (ln_code[l*STORED_W+:STORED_W] == fv_ret_code_q[l*STORED_W+:STORED_W]);
          assert (ln_fold[l*WORD_W+:WORD_W] == fv_ret_fold_q[l*WORD_W+:WORD_W]);
          assert (ln_tag[l*TAG_W+:TAG_W] == fv_ret_tag_q[l*TAG_W+:TAG_W]);
          assert (ln_chk_code[l*STORED_W+:STORED_W] == fv_ret_code_q[l*STORED_W+:STORED_W]);
          assert (ln_chk_fold[l*WORD_W+:WORD_W] == fv_ret_fold_q[l*WORD_W+:WORD_W]);
        end
      end
    end
  end

`ifdef FV_HELPERS
  // the bank pipes hold only accesses that passed the checks above
  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < BANK_LAT; s++) begin
        for (int r = 0; r < NREQ; r++) begin
          automatic int n = 0;
          for (int b = 0; b < BANKS; b++) begin
            if (pipe_valid_q[s*BANKS+b] && int'(pipe_src_q[(s*BANKS+b)*REQ_W+:REQ_W]) == r) n++;
          end
          assert (n <= 1);
        end
        for (int b = 0; b < BANKS; b++) begin
          if (pipe_valid_q[s*BANKS+b]) assert (int'(pipe_src_q[(s*BANKS+b)*REQ_W+:REQ_W]) < NREQ);
        end
      end
    end
  end
`endif

endmodule
