module sk_pwr #(
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set and bank number, kept for the retention states
    parameter DATA_W   = 256,
    parameter ECC_T    = 2,
    parameter GF_M     = 9,
    parameter BANKS    = 16,
    parameter ROWS     = 33554432 / (BANKS * DATA_W),
    parameter PORTS    = 4,
    parameter ID_W     = 6,
    parameter ADDR_W   = 32,
    parameter BANK_IDX = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input clk,
    input rst_n,

    // q-channel
    input      q_reqn,
    output reg q_acceptn,
    output reg q_deny,
    output reg q_active,

    // bank side
    input      pwr_waiting,
    input      pwr_haz_busy,
    input      pwr_wb_pend,
    input      pwr_exit_mode,
    output     pwr_run,
    output     pwr_clk_en,
    output     pwr_retained,
    output     pwr_in_pass,
    output reg pwr_fill_start,
    input      pwr_fill_done,
    output reg pwr_exit_start,
    input      pwr_exit_done
);

  // states; codes above ST_DENY_RUN are left for drain, accept, retained and exit pass
  localparam ST_W = 4;
  localparam [ST_W-1:0] ST_STOPPED = 4'd0;
  localparam [ST_W-1:0] ST_FILL = 4'd1;
  localparam [ST_W-1:0] ST_RUN = 4'd2;
  localparam [ST_W-1:0] ST_DENY_FILL = 4'd3;
  localparam [ST_W-1:0] ST_DENY_RUN = 4'd4;

  // qreqn seen, stopped until the soc asks for the bank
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

  always @(*) begin
    pwr_state_next = pwr_state_q;
    case (pwr_state_q)
      ST_STOPPED: begin
        if (pwr_qreqn_seen) begin
          pwr_state_next = ST_FILL;
        end
      end
      ST_FILL: begin
        if (!pwr_qreqn_seen) begin
          pwr_state_next = pwr_fill_done ? ST_DENY_RUN : ST_DENY_FILL;
        end else if (pwr_fill_done) begin
          pwr_state_next = ST_RUN;
        end
      end
      ST_RUN: begin
        if (!pwr_qreqn_seen) begin
          pwr_state_next = ST_DENY_RUN;
        end
      end
      ST_DENY_FILL: begin
        if (pwr_qreqn_seen) begin
          pwr_state_next = pwr_fill_done ? ST_RUN : ST_FILL;
        end else if (pwr_fill_done) begin
          pwr_state_next = ST_DENY_RUN;
        end
      end
      ST_DENY_RUN: begin
        if (pwr_qreqn_seen) begin
          pwr_state_next = ST_RUN;
        end
      end
      default: begin
        pwr_state_next = ST_STOPPED;
      end
    endcase
  end

  // q-channel outputs straight from flops
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pwr_state_q    <= ST_STOPPED;
      q_acceptn      <= 1'b0;
      q_deny         <= 1'b0;
      q_active       <= 1'b0;
      pwr_fill_start <= 1'b0;
      pwr_exit_start <= 1'b0;
    end else begin
      pwr_state_q    <= pwr_state_next;
      q_acceptn      <= pwr_state_next != ST_STOPPED;
      q_deny         <= pwr_state_next == ST_DENY_FILL || pwr_state_next == ST_DENY_RUN;
      q_active       <= pwr_waiting;
      pwr_fill_start <= pwr_state_q == ST_STOPPED && pwr_state_next == ST_FILL;
      pwr_exit_start <= 1'b0;
    end
  end

  assign pwr_run    = pwr_state_q == ST_RUN || pwr_state_q == ST_DENY_RUN;
  assign pwr_clk_en = pwr_state_q != ST_STOPPED;
  assign pwr_retained = 1'b0;
  assign pwr_in_pass = pwr_state_q == ST_FILL || pwr_state_q == ST_DENY_FILL;

  /* verilator lint_off UNUSEDSIGNAL */
  wire pwr_unused = pwr_haz_busy | pwr_wb_pend | pwr_exit_mode | pwr_exit_done;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
