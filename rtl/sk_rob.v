module sk_rob #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    parameter ID_W   = 6,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ADDR_W = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    rob_alloc_valid,
    rob_alloc_ready,
    rob_alloc_slot,
    rob_alloc_id,
    rob_alloc_last,
    rob_alloc_done,
    rob_alloc_resp,
    rob_fast_valid,
    rob_fast_slot,
    rob_fast_data,
    rob_fast_fault,
    rob_full_valid,
    rob_full_slot,
    rob_full_data,
    rob_full_status,
    s_axi_rvalid,
    s_axi_rready,
    s_axi_rid,
    s_axi_rdata,
    s_axi_rresp,
    s_axi_rlast,
    s_axi_rpoison
);

  `include "sk_params.vh"

  localparam PAR_W = 8;
  localparam ENTRY_W = DATA_W + PAR_W;
  localparam CNT_W = ROB_W + 1;
  localparam SKID_N = DEC_LAT;
  localparam SKID_W = ROB_W + ENTRY_W + 1;

  input clk;
  input rst_n;

  // allocation from the burst sequencer
  input rob_alloc_valid;
  output rob_alloc_ready;
  output [ROB_W-1:0] rob_alloc_slot;
  input [ID_W-1:0] rob_alloc_id;
  input rob_alloc_last;
  input rob_alloc_done;
  input [1:0] rob_alloc_resp;

  // lane fast output, clean words and words that the decoder copies disagree on
  input rob_fast_valid;
  input [ROB_W-1:0] rob_fast_slot;
  input [DATA_W-1:0] rob_fast_data;
  input rob_fast_fault;

  // lane full output, every other word
  input rob_full_valid;
  input [ROB_W-1:0] rob_full_slot;
  input [DATA_W-1:0] rob_full_data;
  input [2:0] rob_full_status;

  // axi read data
  output s_axi_rvalid;
  input s_axi_rready;
  output [ID_W-1:0] s_axi_rid;
  output [DATA_W-1:0] s_axi_rdata;
  output [1:0] s_axi_rresp;
  output s_axi_rlast;
  output s_axi_rpoison;

  // interleaved parity, data bit i in group i mod 8
  function [PAR_W-1:0] rob_parity;
    input [DATA_W-1:0] data;
    integer i;
    begin
      rob_parity = {PAR_W{1'b0}};
      for (i = 0; i < DATA_W; i = i + 1) begin
        rob_parity[i%PAR_W] = rob_parity[i%PAR_W] ^ data[i];
      end
    end
  endfunction

  // slot state
  reg [ROB_W-1:0] rob_head_q;
  reg [ROB_W-1:0] rob_tail_q;
  reg [CNT_W-1:0] rob_count_q;
  reg [ROB_N-1:0] rob_rdy_q;
  reg [ROB_N-1:0] rob_zero_q;
  reg [ROB_N-1:0] rob_last_q;
  reg [ID_W-1:0] rob_id_q[0:ROB_N-1];
  reg [1:0] rob_resp_q[0:ROB_N-1];
  reg rob_rd_pend_q;

  // r output register, head of the r slice
  reg rob_rvalid_q;
  reg [ID_W-1:0] rob_rid_q;
  reg [DATA_W-1:0] rob_rdata_q;
  reg [1:0] rob_rresp_q;
  reg rob_rlast_q;
  reg rob_rpoison_q;

  // second entry of the r slice
  reg rob_held_q;
  reg [ID_W-1:0] rob_held_id_q;
  reg [DATA_W-1:0] rob_held_data_q;
  reg [1:0] rob_held_resp_q;
  reg rob_held_last_q;
  reg rob_held_poison_q;

  // beat that leaves the head
  reg [1:0] rob_new_resp;
  reg rob_new_poison;
  wire [DATA_W-1:0] rob_new_data;

  wire [ENTRY_W-1:0] rob_rf_rd_data;
  wire rob_skid_valid;
  wire [SKID_W-1:0] rob_skid_data;

  // allocation, ready is a register so that it is low in reset
  reg rob_alloc_ready_q;
  wire rob_alloc_fire = rob_alloc_valid && rob_alloc_ready_q;
  assign rob_alloc_ready = rob_alloc_ready_q;
  assign rob_alloc_slot  = rob_tail_q;

  // outcome to response; a flagged fast beat returns as an uncorrectable one
  wire rob_full_bad = !(rob_full_status == DEC_CLEAN || rob_full_status == DEC_CORR);
  wire [1:0] rob_full_resp = rob_full_bad ? RESP_SLVERR : RESP_OKAY;
  wire [1:0] rob_fast_resp = rob_fast_fault ? RESP_SLVERR : RESP_OKAY;

  // buffer parity per source, ahead of the write mux
  wire [ENTRY_W-1:0] rob_full_entry = {rob_parity(rob_full_data), rob_full_data};
  wire [ENTRY_W-1:0] rob_fast_entry = {rob_parity(rob_fast_data), rob_fast_data};

  // head state. The ready and zero flags of the head slot and the slot behind it are kept in
  // their own registers, so the head load does not wait on a slot mux.
  reg rob_head_rdy_q;
  reg rob_head_zero_q;
  reg rob_next_rdy_q;
  reg rob_next_zero_q;

  wire rob_head_avail = |rob_count_q;
  wire [ROB_W-1:0] rob_head_next = rob_head_q + 1'b1;
  wire [ROB_W-1:0] rob_head_after = rob_head_q + {{(ROB_W - 2) {1'b0}}, 2'd2};
  wire rob_head_rdy = rob_head_rdy_q;
  wire rob_head_zero = rob_head_zero_q;
  wire rob_head_fetch = rob_head_rdy && !rob_head_zero;
  wire rob_next_fetch = rob_next_rdy_q && !rob_next_zero_q;
  wire [1:0] rob_head_resp = rob_resp_q[rob_head_q];

  // head load, one source at most. The slice takes a beat whenever its second entry is free, so
  // the load and every buffer write decision come from registers and never from rready.
  wire rob_r_free = !rob_held_q;
  wire rob_head_open = rob_r_free && !rob_rd_pend_q && rob_head_avail && !rob_head_rdy;
  wire rob_full_hit = rob_full_valid && rob_full_slot == rob_head_q;
  wire rob_fast_hit = rob_fast_valid && rob_fast_slot == rob_head_q;
  wire rob_ld_rf = rob_r_free && rob_rd_pend_q;
  wire rob_ld_zero = rob_r_free && !rob_rd_pend_q && rob_head_rdy && rob_head_zero;
  wire rob_ld_full = rob_head_open && rob_full_hit;
  wire rob_ld_fast = rob_head_open && rob_fast_hit && !rob_full_hit;
  wire rob_advance = rob_ld_rf || rob_ld_zero || rob_ld_full || rob_ld_fast;

  // buffer read, issued for the head or, while the head leaves, for the slot behind it
  wire rob_rd_issue = rob_advance ? rob_next_fetch : (rob_head_fetch && !rob_rd_pend_q);
  wire [ROB_W-1:0] rob_rd_slot = rob_advance ? rob_head_next : rob_head_q;

  // beat read back from the buffer
  wire [DATA_W-1:0] rob_rf_data = rob_rf_rd_data[DATA_W-1:0];
  wire [PAR_W-1:0] rob_rf_par = rob_rf_rd_data[DATA_W+:PAR_W];
  wire rob_par_err = |(rob_parity(rob_rf_data) ^ rob_rf_par);
  wire rob_rf_bad = rob_par_err || rob_head_resp == RESP_SLVERR;

  // buffer write: full path first, then the skid, then a fast beat
  wire rob_full_keep = rob_full_valid && !rob_ld_full;
  wire rob_fast_keep = rob_fast_valid && !rob_ld_fast;
  wire rob_wr_full = rob_full_keep;
  wire rob_wr_skid = !rob_full_keep && rob_skid_valid;
  wire rob_wr_fast = !rob_full_keep && !rob_skid_valid && rob_fast_keep;
  wire rob_wr_en = rob_wr_full || rob_wr_skid || rob_wr_fast;
  wire rob_skid_push = rob_fast_keep && (rob_full_keep || rob_skid_valid);
  wire rob_skid_pop = rob_wr_skid;

  wire rob_wr_fault;
  wire [ROB_W-1:0] rob_wr_slot;
  wire [ENTRY_W-1:0] rob_wr_entry;
  assign {rob_wr_fault, rob_wr_slot, rob_wr_entry} =
      rob_wr_full ? {1'b0, rob_full_slot, rob_full_entry} :
      rob_wr_skid ? rob_skid_data : {rob_fast_fault, rob_fast_slot, rob_fast_entry};
  wire [1:0] rob_wr_resp = rob_wr_full ? rob_full_resp : rob_wr_fault ? RESP_SLVERR : RESP_OKAY;

  // skid for a fast beat that meets a full-path write. Each full-path word left the write port
  // free when it passed the fast output, fewer than DEC_LAT cycles earlier, so the skid never
  // holds more than DEC_LAT - 1 beats and allocation never waits for it.
  sk_rob_skid #(
      .WIDTH(SKID_W),
      .DEPTH(SKID_N)
  ) u_skid (
      .clk           (clk),
      .rst_n         (rst_n),
      .skid_push     (rob_skid_push),
      .skid_push_data({rob_fast_fault, rob_fast_slot, rob_fast_entry}),
      .skid_pop      (rob_skid_pop),
      .skid_valid    (rob_skid_valid),
      .skid_data     (rob_skid_data)
  );

  // beat buffer
  sk_rf_1r1w #(
      .DEPTH(ROB_N),
      .WIDTH(ENTRY_W)
  ) u_rf (
      .clk       (clk),
      .rf_wr_en  (rob_wr_en),
      .rf_wr_addr(rob_wr_slot),
      .rf_wr_data(rob_wr_entry),
      .rf_rd_en  (rob_rd_issue),
      .rf_rd_addr(rob_rd_slot),
      .rf_rd_data(rob_rf_rd_data)
  );

  // pointers and occupancy
  wire [CNT_W-1:0] rob_count_next =
      rob_count_q + {{(CNT_W - 1) {1'b0}}, rob_alloc_fire} - {{(CNT_W - 1) {1'b0}}, rob_advance};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_head_q    <= {ROB_W{1'b0}};
      rob_tail_q    <= {ROB_W{1'b0}};
      rob_count_q   <= {CNT_W{1'b0}};
      rob_alloc_ready_q <= 1'b0;
      rob_rd_pend_q <= 1'b0;
    end else begin
      if (rob_advance) begin
        rob_head_q <= rob_head_next;
      end
      if (rob_alloc_fire) begin
        rob_tail_q <= rob_tail_q + 1'b1;
      end
      rob_count_q <= rob_count_next;
      rob_alloc_ready_q <= !rob_count_next[ROB_W];
      rob_rd_pend_q <= rob_rd_issue || (rob_rd_pend_q && !rob_advance);
    end
  end

  // slot flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_rdy_q  <= {ROB_N{1'b0}};
      rob_zero_q <= {ROB_N{1'b0}};
    end else begin
      if (rob_advance) begin
        rob_rdy_q[rob_head_q] <= 1'b0;
      end
      if (rob_wr_en) begin
        rob_rdy_q[rob_wr_slot] <= 1'b1;
      end
      if (rob_alloc_fire) begin
        rob_rdy_q[rob_tail_q]  <= rob_alloc_done;
        rob_zero_q[rob_tail_q] <= rob_alloc_done;
      end
    end
  end

  // head flags after this cycle's updates: an allocation overrides a write, which overrides the
  // clear of the slot that leaves
  wire rob_alloc_at_head = rob_alloc_fire && rob_tail_q == rob_head_q;
  wire rob_alloc_at_next = rob_alloc_fire && rob_tail_q == rob_head_next;
  wire rob_alloc_at_after = rob_alloc_fire && rob_tail_q == rob_head_after;
  wire rob_wr_at_head = rob_wr_en && rob_wr_slot == rob_head_q;
  wire rob_wr_at_next = rob_wr_en && rob_wr_slot == rob_head_next;
  wire rob_wr_at_after = rob_wr_en && rob_wr_slot == rob_head_after;

  wire rob_stay_rdy = rob_alloc_at_head ? rob_alloc_done : rob_wr_at_head || rob_head_rdy_q;
  wire rob_stay_zero = rob_alloc_at_head ? rob_alloc_done : rob_head_zero_q;
  wire rob_next_rdy = rob_alloc_at_next ? rob_alloc_done : rob_wr_at_next || rob_next_rdy_q;
  wire rob_next_zero = rob_alloc_at_next ? rob_alloc_done : rob_next_zero_q;
  wire rob_after_rdy = rob_alloc_at_after ? rob_alloc_done :
      rob_wr_at_after || rob_rdy_q[rob_head_after];
  wire rob_after_zero = rob_alloc_at_after ? rob_alloc_done : rob_zero_q[rob_head_after];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_head_rdy_q  <= 1'b0;
      rob_head_zero_q <= 1'b0;
      rob_next_rdy_q  <= 1'b0;
      rob_next_zero_q <= 1'b0;
    end else if (rob_advance) begin
      rob_head_rdy_q  <= rob_next_rdy;
      rob_head_zero_q <= rob_next_zero;
      rob_next_rdy_q  <= rob_after_rdy;
      rob_next_zero_q <= rob_after_zero;
    end else begin
      rob_head_rdy_q  <= rob_stay_rdy;
      rob_head_zero_q <= rob_stay_zero;
      rob_next_rdy_q  <= rob_next_rdy;
      rob_next_zero_q <= rob_next_zero;
    end
  end

  // slot payload
  always @(posedge clk) begin
    if (rob_alloc_fire) begin
      rob_id_q[rob_tail_q]   <= rob_alloc_id;
      rob_last_q[rob_tail_q] <= rob_alloc_last;
      rob_resp_q[rob_tail_q] <= rob_alloc_resp;
    end
    if (rob_wr_en) begin
      rob_resp_q[rob_wr_slot] <= rob_wr_resp;
    end
  end

  // head beat response
  always @(*) begin
    if (rob_ld_rf) begin
      rob_new_resp   = rob_rf_bad ? RESP_SLVERR : RESP_OKAY;
      rob_new_poison = rob_rf_bad;
    end else if (rob_ld_zero) begin
      rob_new_resp   = rob_head_resp;
      rob_new_poison = 1'b0;
    end else if (rob_ld_full) begin
      rob_new_resp   = rob_full_resp;
      rob_new_poison = rob_full_bad;
    end else if (rob_ld_fast) begin
      rob_new_resp   = rob_fast_resp;
      rob_new_poison = rob_fast_fault;
    end else begin
      rob_new_resp   = RESP_OKAY;
      rob_new_poison = 1'b0;
    end
  end

  // beats without bank access load zero data
  assign rob_new_data = ({DATA_W{rob_ld_rf}} & rob_rf_data) |
                        ({DATA_W{rob_ld_full}} & rob_full_data) |
                        ({DATA_W{rob_ld_fast}} & rob_fast_data);

  // r slice: the output register takes the held beat first, and a beat that meets a stalled
  // output register waits in the second entry
  wire rob_r_take = !rob_rvalid_q || s_axi_rready;
  wire rob_r_load = rob_r_take && (rob_held_q || rob_advance);
  wire rob_hold_load = rob_advance && !rob_r_take;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rob_rvalid_q  <= 1'b0;
      rob_held_q    <= 1'b0;
      rob_rid_q     <= {ID_W{1'b0}};
      rob_rresp_q   <= RESP_OKAY;
      rob_rlast_q   <= 1'b0;
      rob_rpoison_q <= 1'b0;
    end else begin
      if (rob_r_take) begin
        rob_rvalid_q <= rob_held_q || rob_advance;
      end
      rob_held_q <= (rob_held_q || rob_advance) && !rob_r_take;
      if (rob_r_load) begin
        rob_rid_q     <= rob_held_q ? rob_held_id_q : rob_id_q[rob_head_q];
        rob_rresp_q   <= rob_held_q ? rob_held_resp_q : rob_new_resp;
        rob_rlast_q   <= rob_held_q ? rob_held_last_q : rob_last_q[rob_head_q];
        rob_rpoison_q <= rob_held_q ? rob_held_poison_q : rob_new_poison;
      end else if (rob_r_take) begin
        // response, rlast and poison read zero while rvalid is low
        {rob_rresp_q, rob_rlast_q, rob_rpoison_q} <= {RESP_OKAY, 2'b00};
      end
    end
  end

  always @(posedge clk) begin
    if (rob_r_load) begin
      rob_rdata_q <= rob_held_q ? rob_held_data_q : rob_new_data;
    end
    if (rob_hold_load) begin
      rob_held_id_q     <= rob_id_q[rob_head_q];
      rob_held_data_q   <= rob_new_data;
      rob_held_resp_q   <= rob_new_resp;
      rob_held_last_q   <= rob_last_q[rob_head_q];
      rob_held_poison_q <= rob_new_poison;
    end
  end

  assign s_axi_rvalid  = rob_rvalid_q;
  assign s_axi_rid     = rob_rid_q;
  assign s_axi_rdata   = rob_rdata_q;
  assign s_axi_rresp   = rob_rresp_q;
  assign s_axi_rlast   = rob_rlast_q;
  assign s_axi_rpoison = rob_rpoison_q;

endmodule
