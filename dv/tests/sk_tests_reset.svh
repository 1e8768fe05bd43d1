// reset from any start state: outputs in and after reset, register values, first traffic

localparam logic [11:0] RS_REGS[12] = '{
    REG_ID,
    REG_GEOMETRY,
    REG_CTRL,
    REG_WRR0,
    REG_WRR1,
    REG_CE_THRESH,
    REG_SCRUB_PERIOD,
    REG_SCRUB_BACKLOG,
    REG_EXIT_MODE,
    REG_IRQ_SPACING,
    REG_IRQ_ENABLE,
    REG_STATUS
};

class sk_tests_reset extends sk_tb_steps;

function automatic bit ctl_outputs_known();
  return !$isunknown(
      {s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid, apb_pready,
       apb_pslverr, q_acceptn, q_deny, q_active, alarm_ce, alarm_ue, alarm_hard, alarm_cfg, irq}
  );
endfunction

task automatic rs_check_in_reset(input string when);
  n_checks++;
  if (!ctl_outputs_known()) begin
    `SK_ERR(("reset_state: a control output is unknown %s", when));
  end else if ({s_axi_awready, s_axi_wready, s_axi_bvalid, s_axi_arready, s_axi_rvalid}
               != '0 || {apb_pready, apb_pslverr} != '0) begin
    `SK_ERR(("reset_state: an AXI ready or valid, PREADY or PSLVERR is high %s", when));
  end else if ({q_acceptn, q_deny, q_active} != '0) begin
    `SK_ERR(("reset_state: QACCEPTn 0x%0h QDENY 0x%0h QACTIVE 0x%0h %s, expected all low",
             q_acceptn, q_deny, q_active, when));
  end else if ({alarm_ce, alarm_ue, alarm_hard, alarm_cfg, irq} != '0) begin
    `SK_ERR(("reset_state: an alarm or the interrupt is high %s", when));
  end
endtask

task automatic t_reset_state();
  logic [31:0] v;
  bit          unknown_seen;
  set_all_reqn(1'b1);
  @(negedge clk);
  rst_n = 1'b0;
  for (int c = 0; c < 8; c++) begin
    @(negedge clk);
    rs_check_in_reset($sformatf("%0d cycles into reset", c + 1));
  end

  // the synchronizer holds the block in reset for two more rising edges
  rst_n = 1'b1;
  for (int c = 0; c < 2; c++) begin
    @(negedge clk);
    rs_check_in_reset($sformatf("%0d cycles after rst_n rose", c + 1));
  end

  // known outputs through the fill, while the register port polls the banks
  unknown_seen = 0;
  fork
    begin
      for (int c = 0; c < ROWS + 400 && !unknown_seen; c++) begin
        @(negedge clk);
        n_checks++;
        if (!ctl_outputs_known()) begin
          unknown_seen = 1;
          `SK_ERR(("reset_state: a control output is unknown %0d cycles after reset", c + 3));
        end
      end
    end
    wait_running(all_banks());
  join

  // reset values, predicted by the model
  foreach (RS_REGS[i]) apb_rd(RS_REGS[i], v);
  check_log();

  // first traffic on every port
  for (int p = 0; p < PORTS; p++) begin
    for (int k = 0; k < 2; k++) write_word(p, k, p * 37 + k * 11, rand_data());
  end
  quiesce();
  for (int p = 0; p < PORTS; p++) begin
    for (int k = 0; k < 2; k++) read_word((p + 1) % PORTS, k, p * 37 + k * 11);
    read_word(p, 3, NWORDS - 1 - p);
  end
  quiesce();
  check_log();
  summary = "outputs low in reset and known after it, register reset values, then traffic on every port";
endtask

task automatic t_dispatch_reset(input string name, inout bit found);
  case (name)
    "reset_state": begin
      found = 1;
      t_reset_state();
    end
    default: ;
  endcase
endtask

endclass
