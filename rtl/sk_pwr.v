module sk_pwr #(
    parameter DATA_W   = 256,
    parameter ECC_T    = 2,
    parameter GF_M     = 9,
    parameter BANKS    = 16,
    parameter ROWS     = 33554432 / (BANKS * DATA_W),
    parameter PORTS    = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set and bank number, kept on every module
    parameter ID_W     = 6,
    parameter ADDR_W   = 32,
    parameter BANK_IDX = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    q_reqn,
    q_acceptn,
    q_deny,
    q_active,
    pwr_waiting,
    pwr_haz_busy,
    pwr_wb_pend,
    pwr_exit_mode,
    pwr_run,
    pwr_acc_hold,
    pwr_clk_en,
    pwr_retained,
    pwr_in_pass,
    pwr_fill_start,
    pwr_fill_done,
    pwr_exit_start,
    pwr_exit_done
);

  `include "sk_params.vh"

  input clk;
  input rst_n;

  // q-channel
  input q_reqn;
  output reg q_acceptn;
  output reg q_deny;
  output reg q_active;

  // bank side
  input pwr_waiting;
  input pwr_haz_busy;
  input pwr_wb_pend;
  input pwr_exit_mode;
  output pwr_run;
  output reg pwr_acc_hold;
  output pwr_clk_en;
  output pwr_retained;
  output pwr_in_pass;
  output reg pwr_fill_start;
  input pwr_fill_done;
  output reg pwr_exit_start;
  input pwr_exit_done;

  // states
  localparam ST_W = 4;
  localparam [ST_W-1:0] ST_STOPPED = 4'd0;
  localparam [ST_W-1:0] ST_FILL = 4'd1;
  localparam [ST_W-1:0] ST_FILL_DENY = 4'd2;
  localparam [ST_W-1:0] ST_RUN = 4'd3;
  localparam [ST_W-1:0] ST_DRAIN = 4'd4;
  localparam [ST_W-1:0] ST_RUN_DENY = 4'd5;
  localparam [ST_W-1:0] ST_RETAINED = 4'd6;
  localparam [ST_W-1:0] ST_EXIT = 4'd7;
  localparam [ST_W-1:0] ST_EXIT_DENY = 4'd8;

  // Drain length. A port or patrol read accepted in the second drain cycle, the last one, has its
  // hard fault held for repair LANE_LAT + 8 cycles later, in the last drain cycle. An rmw read
  // keeps its table entry, which the deny test also sees, until after its hard fault is held.
  localparam DRAIN_CYCLES = LANE_LAT + 10;
  localparam DRAIN_W = $clog2(DRAIN_CYCLES);
  localparam [DRAIN_W-1:0] DRAIN_LAST = DRAIN_CYCLES - 1;
  // count of the drain cycle before the address hold
  localparam [DRAIN_W-1:0] DRAIN_PRE_HOLD = DRAIN_CYCLES - 4;

  // qreqn seen, low from reset so the bank stays stopped
  wire pwr_qreqn_seen;

  sk_sync3 #(
      .RESET_VALUE(1'b0)
  ) u_qreqn_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .sync_in (q_reqn),
      .sync_out(pwr_qreqn_seen)
  );

  reg [ST_W-1:0] pwr_state_q;
  reg [ST_W-1:0] pwr_state_next;
  reg [DRAIN_W-1:0] pwr_drain_cnt_q;

  wire pwr_drain_end = pwr_drain_cnt_q == DRAIN_LAST;
  wire pwr_deny_cond = pwr_haz_busy || pwr_wb_pend || pwr_waiting || q_active;

  // next state
  always @(*) begin
    pwr_state_next = pwr_state_q;
    case (pwr_state_q)
      ST_STOPPED: begin
        if (pwr_qreqn_seen) begin
          pwr_state_next = ST_FILL;
        end
      end
      ST_FILL: begin
        if (pwr_fill_done) begin
          pwr_state_next = pwr_qreqn_seen ? ST_RUN : ST_RUN_DENY;
        end else if (!pwr_qreqn_seen) begin
          pwr_state_next = ST_FILL_DENY;
        end
      end
      ST_FILL_DENY: begin
        if (pwr_fill_done) begin
          pwr_state_next = pwr_qreqn_seen ? ST_RUN : ST_RUN_DENY;
        end else if (pwr_qreqn_seen) begin
          pwr_state_next = ST_FILL;
        end
      end
      ST_RUN: begin
        if (!pwr_qreqn_seen) begin
          pwr_state_next = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (pwr_qreqn_seen) begin
          pwr_state_next = ST_RUN;
        end else if (pwr_drain_end) begin
          pwr_state_next = pwr_deny_cond ? ST_RUN_DENY : ST_RETAINED;
        end
      end
      ST_RUN_DENY: begin
        if (pwr_qreqn_seen) begin
          pwr_state_next = ST_RUN;
        end
      end
      ST_RETAINED: begin
        if (pwr_qreqn_seen) begin
          pwr_state_next = pwr_exit_mode ? ST_FILL : ST_EXIT;
        end
      end
      ST_EXIT: begin
        if (pwr_exit_done) begin
          pwr_state_next = pwr_qreqn_seen ? ST_RUN : ST_RUN_DENY;
        end else if (!pwr_qreqn_seen) begin
          pwr_state_next = ST_EXIT_DENY;
        end
      end
      ST_EXIT_DENY: begin
        if (pwr_exit_done) begin
          pwr_state_next = pwr_qreqn_seen ? ST_RUN : ST_RUN_DENY;
        end else if (pwr_qreqn_seen) begin
          pwr_state_next = ST_EXIT;
        end
      end
      default: begin
        pwr_state_next = ST_STOPPED;
      end
    endcase
  end

  wire pwr_next_gated = pwr_state_next == ST_STOPPED || pwr_state_next == ST_RETAINED;
  wire pwr_next_deny = pwr_state_next == ST_FILL_DENY || pwr_state_next == ST_RUN_DENY ||
      pwr_state_next == ST_EXIT_DENY;
  wire pwr_from_gated = pwr_state_q == ST_STOPPED || pwr_state_q == ST_RETAINED;

  // The macro clock enable is a flop of the next state, so the edge that ends the last drain
  // cycle still clocks an access held in the bank input register, and the enable is high two
  // cycles before the first fill row reaches the macro.
  reg pwr_clk_en_q;

  // the run flag feeds every window and the scrubber's next request, so it is a flop too
  reg pwr_run_q;

  // state, drain count and q-channel outputs, all from flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_state_q     <= ST_STOPPED;
      pwr_drain_cnt_q <= {DRAIN_W{1'b0}};
      pwr_clk_en_q    <= 1'b0;
      pwr_run_q       <= 1'b0;
      pwr_acc_hold    <= 1'b0;
      q_acceptn       <= 1'b0;
      q_deny          <= 1'b0;
      q_active        <= 1'b0;
      pwr_fill_start  <= 1'b0;
      pwr_exit_start  <= 1'b0;
    end else begin
      pwr_state_q <= pwr_state_next;
      if (pwr_state_q == ST_DRAIN && pwr_state_next == ST_DRAIN) begin
        pwr_drain_cnt_q <= pwr_drain_cnt_q + 1'b1;
      end else begin
        pwr_drain_cnt_q <= {DRAIN_W{1'b0}};
      end
      pwr_clk_en_q   <= !pwr_next_gated;
      pwr_run_q      <= pwr_state_next == ST_RUN || pwr_state_next == ST_RUN_DENY;
      pwr_acc_hold   <= pwr_state_q == ST_DRAIN && pwr_state_next == ST_DRAIN &&
          pwr_drain_cnt_q >= DRAIN_PRE_HOLD;
      q_acceptn      <= !pwr_next_gated;
      q_deny         <= pwr_next_deny;
      q_active       <= pwr_waiting;
      pwr_fill_start <= pwr_from_gated && pwr_state_next == ST_FILL;
      pwr_exit_start <= pwr_from_gated && pwr_state_next == ST_EXIT;
    end
  end

  assign pwr_run = pwr_run_q;
  assign pwr_clk_en = pwr_clk_en_q;
  assign pwr_retained = pwr_state_q == ST_RETAINED;
  assign pwr_in_pass  = pwr_state_q == ST_FILL || pwr_state_q == ST_FILL_DENY ||
      pwr_state_q == ST_EXIT || pwr_state_q == ST_EXIT_DENY;

endmodule
