// patrol reads accepted while the synchronized chirp input is high, by the rule that let them in,
// for the tests that bound reads in ramps; cleared by the test
package sk_chirp_cov_pkg;
  longint granted;
  longint ramp_held;
  longint ramp_waited;
  longint ramp_new;
  longint forced;

  function automatic void clear();
    granted     = 0;
    ramp_held   = 0;
    ramp_waited = 0;
    ramp_new    = 0;
    forced      = 0;
  endfunction
endpackage

module sk_chirp_cov #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4
) (
    clk,
    rst_n,
    exit_start,
    exit_done,
    bank_run,
    sc_req,
    sc_acc_valid,
    sc_acc_we,
    sc_acc_tag,
    sc_pos,
    sc_on,
    sc_passes,
    sc_lock_wait,
    cfg_scrub_period,
    cfg_scrub_backlog,
    cfg_chirp_align,
    ch_window
);

  `include "sk_params.vh"

  input logic clk;
  input logic rst_n;
  input logic [BANKS-1:0] exit_start;
  input logic [BANKS-1:0] exit_done;
  input logic [BANKS-1:0] bank_run;
  input logic [BANKS-1:0] sc_req;
  input logic sc_acc_valid;
  input logic sc_acc_we;
  input logic [TAG_W-1:0] sc_acc_tag;
  input logic [WORD_W-1:0] sc_pos;
  input logic sc_on;
  input logic [31:0] sc_passes;
  input logic [HAZ_N-1:0] sc_lock_wait;
  input logic [23:0] cfg_scrub_period;
  input logic [15:0] cfg_scrub_backlog;
  input logic cfg_chirp_align;
  input logic ch_window;

  localparam int PH_RAMP = 0;
  localparam int PH_GUARD = 1;
  localparam int PH_OPEN = 2;
  localparam int PH_SPENT = 3;

  localparam int ACT_PRESENTED = 0;
  localparam int ACT_GRANTED = 1;
  localparam int ACT_FORCED = 2;
  localparam int ACT_SKIPPED = 3;

  localparam int CR_BELOW = 0;
  localparam int CR_AT_LIMIT = 1;

  localparam longint LAG_DEFAULT = NWORDS / 32;

  // patrol actions by the phase of the chirp window and the credits against the lag limit, with
  // alignment on
  covergroup cg_chirp_patrol with function sample (int phase, int action, int credits);
    cp_phase: coverpoint phase {
      bins ramp = {PH_RAMP}; bins guard = {PH_GUARD}; bins open = {PH_OPEN}; bins spent = {PH_SPENT};
    }
    cp_action: coverpoint action {
      bins presented = {ACT_PRESENTED}; bins granted = {ACT_GRANTED}; bins forced = {ACT_FORCED};
      bins skipped = {ACT_SKIPPED};
    }
    cp_credits: coverpoint credits {bins below = {CR_BELOW}; bins at_limit = {CR_AT_LIMIT};}
    x_patrol: cross cp_phase, cp_action, cp_credits;
  endgroup

  cg_chirp_patrol cov_patrol = new;

  bit cov_on = 1'b0;
  always @(posedge clk) if (!rst_n) cov_on <= 1'b1;

  // The synchronized level is not a scrubber port, so it comes from the chirp unit beside it. The
  // path is given from the testbench, because an upward name would also meet the testbench's own
  // chirp source of the same instance name.
  wire level = tb.u_dut.u_chirp.ch_level;

  // window phase: closed after it has opened in this gap means closed on WINDOW (or on a larger
  // GUARD written while it was open)
  bit          opened;
  int          phase;

  // request of the patrol: its start, the window when it was chosen, and a committed lock wait
  logic [BANKS-1:0] req_q;
  bit               acc_q;
  bit               window_q;
  bit               chosen_open;
  bit               waited;
  bit               episode_waited;
  logic [BANKS-1:0] exit_busy;

  // credits as the patrol earns and spends them, from the start of each pass and its visits; the
  // counts can lag the design's by a cycle, which moves a sample across the lag limit at most
  longint           credits;
  longint           earn_phase;
  longint           period;
  bit               started;
  logic [31:0]      passes_q;
  logic [WORD_W-1:0] pos_q;

  function automatic longint lag_limit();
    return (cfg_scrub_backlog != 0) ? longint'(cfg_scrub_backlog) : LAG_DEFAULT;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      opened         <= 1'b0;
      req_q          <= '0;
      acc_q          <= 1'b0;
      window_q       <= 1'b0;
      chosen_open    <= 1'b0;
      waited         <= 1'b0;
      episode_waited <= 1'b0;
      exit_busy      <= '0;
      credits        <= 0;
      earn_phase     <= 0;
      period         <= 0;
      started        <= 1'b0;
      passes_q       <= '0;
      pos_q          <= '0;
    end else begin
      bit     patrol_acc;
      bit     fresh;
      bit     visit;
      bit     skip;
      int     crd;
      longint c;

      // window phase of this cycle
      if (ch_window) phase = PH_OPEN;
      else if (level) phase = PH_RAMP;
      else if (opened) phase = PH_SPENT;
      else phase = PH_GUARD;
      opened <= cfg_chirp_align && !level && (opened || ch_window);

      // exit passes share the requester, so a new request is the patrol's only without them
      exit_busy <= (exit_busy | exit_start) & ~exit_done;

      patrol_acc = sc_acc_valid && !sc_acc_we && sc_acc_tag == '0;
      fresh = (sc_req != '0) && (req_q == '0 || acc_q || sc_req != req_q);
      if (fresh) begin
        chosen_open    <= window_q;
        episode_waited <= waited;
      end
      if (sc_lock_wait != '0) waited <= 1'b1;
      else if (patrol_acc) waited <= 1'b0;
      req_q    <= sc_req;
      acc_q    <= sc_acc_valid;
      window_q <= ch_window;

      // credits: one in the first cycle of a pass, then one every period from it
      c = credits;
      visit = sc_on && started && sc_pos != pos_q;
      skip = visit && bank_run[tb.u_model.bank_of(longint'(pos_q))] !== 1'b1;
      if (!sc_on) begin
        c = 0;
        started <= 1'b0;
      end else if (!started || sc_passes != passes_q) begin
        c = c + 1;
        period     <= cfg_scrub_period;
        earn_phase <= 1;
        started    <= 1'b1;
      end else if (period != 0) begin
        if (earn_phase >= period) begin
          c = c + 1;
          earn_phase <= 1;
        end else earn_phase <= earn_phase + 1;
      end
      crd = (credits >= lag_limit()) ? CR_AT_LIMIT : CR_BELOW;
      if (visit && c > 0) c = c - 1;
      credits  <= c;
      passes_q <= sc_passes;
      pos_q    <= sc_pos;

      // samples with alignment on; a credit is needed for every action, so none is sampled at 0
      if (cov_on && cfg_chirp_align && credits > 0) begin
        if (fresh && exit_busy == '0 && exit_start == '0)
          cov_patrol.sample(phase, ACT_PRESENTED, crd);
        if (patrol_acc) cov_patrol.sample(phase, ACT_GRANTED, crd);
        if (skip) cov_patrol.sample(phase, ACT_SKIPPED, crd);
      end

      // the rule of SCRUB_FORCED, and the reads in ramps by what allowed them
      if (patrol_acc) begin
        bit held;
        bit forced;
        held   = fresh ? window_q : chosen_open;
        forced = cfg_chirp_align && !ch_window && !held;
        sk_chirp_cov_pkg::granted++;
        if (forced) begin
          sk_chirp_cov_pkg::forced++;
          if (cov_on && credits > 0) cov_patrol.sample(phase, ACT_FORCED, crd);
        end
        if (cfg_chirp_align && level) begin
          if (held) sk_chirp_cov_pkg::ramp_held++;
          else if (fresh ? waited : episode_waited) sk_chirp_cov_pkg::ramp_waited++;
          else sk_chirp_cov_pkg::ramp_new++;
        end
      end
    end
  end

endmodule

bind sk_scrub sk_chirp_cov #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS)
) u_chirp_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .exit_start       (exit_start),
    .exit_done        (exit_done),
    .bank_run         (bank_run),
    .sc_req           (sc_req),
    .sc_acc_valid     (sc_acc_valid),
    .sc_acc_we        (sc_acc_we),
    .sc_acc_tag       (sc_acc_tag),
    .sc_pos           (sc_pos),
    .sc_on            (sc_on),
    .sc_passes        (sc_passes),
    .sc_lock_wait     (sc_lock_wait),
    .cfg_scrub_period (cfg_scrub_period),
    .cfg_scrub_backlog(cfg_scrub_backlog),
    .cfg_chirp_align  (cfg_chirp_align),
    .ch_window        (ch_window)
);
