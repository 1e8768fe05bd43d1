// tests of the synthesized netlist, which name its flops

// An upset is made by holding the output of one flop of the second CE_THRESH copy inverted over
// one rising edge. Its enable is low, so the flop stores the inverted value through its hold path
// and keeps it after the release.
task automatic t_cfg_flip_netlist();
  localparam logic [31:0] THRESH = 32'h0000_0123;
  logic [31:0] v;
  logic        stored;
  start_all();
  apb_wr(REG_CE_THRESH, THRESH);
  apb_wr(REG_IRQ_ENABLE, 32'h8);
  repeat (8) @(posedge clk);
  check_log();

  // flip bit 0 of the second copy
  @(negedge clk);
  stored = u_dut.\u_regs.u_shadow .\sh_thresh_q[0]$_DFF_PN0_ .QN;
  if ($isunknown(stored)) `SK_ERR(("cfg_flip_netlist: second copy flop unknown before the flip"));
  if (stored) force u_dut.\u_regs.u_shadow .\sh_thresh_q[0]$_DFF_PN0_ .QN = 1'b0;
  else force u_dut.\u_regs.u_shadow .\sh_thresh_q[0]$_DFF_PN0_ .QN = 1'b1;
  u_model.make_uncertain("a configuration flop flipped by the test");
  u_safety.expect_by(3, cycle + CFG_ALARM_MAX, "configuration copies differ");
  @(negedge clk);
  release u_dut.\u_regs.u_shadow .\sh_thresh_q[0]$_DFF_PN0_ .QN;
  cfg_wait_level(1'b1, "the flip");
  cfg_hold_level(1'b1, 100, "the mismatch");
  n_checks++;
  if (u_dut.\u_regs.u_shadow .\sh_thresh_q[0]$_DFF_PN0_ .QN !== ~stored)
    `SK_ERR(("cfg_flip_netlist: the flop did not keep the flip"));
  apb_rd(REG_CE_THRESH, v);
  n_checks++;
  if (v != THRESH) `SK_ERR(("cfg_flip_netlist: CE_THRESH read 0x%0h, first copy 0x%0h", v, THRESH));
  cfg_check_regs(1'b1, "with the copies differing");

  // a write makes the copies equal again, the alarm stays until cleared
  apb_wr(REG_CE_THRESH, THRESH);
  cfg_hold_level(1'b1, 50, "equal copies before the clear");
  cfg_check_regs(1'b1, "with equal copies before the clear");
  apb_wr(REG_STATUS, 32'h8);
  cfg_wait_level(1'b0, "the clear with equal copies");
  cfg_hold_level(1'b0, 50, "equal copies after the clear");
  cfg_check_regs(1'b0, "after the clear with equal copies");
  check_log();
  summary = "a flipped flop of the second CE_THRESH copy sets CFG_MISMATCH and alarm_cfg until cleared";
endtask

task automatic t_dispatch_netlist(input string name, inout bit found);
  case (name)
    "cfg_flip_netlist": begin
      found = 1;
      t_cfg_flip_netlist();
    end
    default: ;
  endcase
endtask
