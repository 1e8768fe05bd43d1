`include "sk_tb_defs.svh"
module sk_safety_bfm (
    input logic        clk,
    input logic        rst_n,
    input logic        alarm_ce,
    input logic        alarm_ue,
    input logic        alarm_hard,
    input logic        alarm_cfg,
    input logic        alarm_dec,
    input logic        irq,
    input logic [63:0] cycle
);

  // alarm order as in the ALARM register: ce, ue, hard, cfg, irq, dec
  localparam int NALARM = 6;

  logic   [NALARM-1:0] level;
  longint              rise_cycle[NALARM];
  longint              due_cycle [NALARM];
  bit                  due       [NALARM];
  string               due_what  [NALARM];
  int                  checked;

  assign level = {alarm_dec, irq, alarm_cfg, alarm_hard, alarm_ue, alarm_ce};

  function automatic string name(input int a);
    case (a)
      0: return "alarm_ce";
      1: return "alarm_ue";
      2: return "alarm_hard";
      3: return "alarm_cfg";
      4: return "irq";
      default: return "alarm_dec";
    endcase
  endfunction

  // the model calls this when an event must raise alarm a by cycle c
  function automatic void expect_by(input int a, input longint c, input string what);
    if (!due[a] || c < due_cycle[a]) begin
      due[a]       = 1'b1;
      due_cycle[a] = c;
      due_what[a]  = what;
    end
  endfunction

  function automatic void clear_due();
    for (int a = 0; a < NALARM; a++) due[a] = 1'b0;
  endfunction

  initial begin
    checked = 0;
    for (int a = 0; a < NALARM; a++) begin
      rise_cycle[a] = -1;
      due[a] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!tb.armed) begin
      for (int a = 0; a < NALARM; a++) due[a] = 1'b0;
    end else if (!rst_n) begin
      if (level !== '0) `SK_ERR(("safety: alarm or irq not low in reset (%b)", level));
      for (int a = 0; a < NALARM; a++) due[a] = 1'b0;
    end else begin
      if ($isunknown(level)) `SK_ERR(("safety: unknown alarm level %b", level));
      for (int a = 0; a < NALARM; a++) begin
        if (level[a] && rise_cycle[a] < 0) rise_cycle[a] = cycle;
        if (!level[a]) rise_cycle[a] = -1;
        if (due[a] && level[a]) begin
          due[a] = 1'b0;
          checked++;
        end else if (due[a] && cycle > due_cycle[a]) begin
          `SK_ERR(("safety: %s not high by cycle %0d (%s)", name(a), due_cycle[a], due_what[a]));
          due[a] = 1'b0;
        end
      end
    end
  end

endmodule
