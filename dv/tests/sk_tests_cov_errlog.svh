// two decoder lanes reporting a hard fault at one fold address in one cycle

localparam logic [11:0] CE_HARD_COUNT = 12'h054;
localparam logic [11:0] CE_HARD_INFO = 12'h058;
localparam logic [11:0] CE_INJ_KEY = 12'h080;
localparam logic [11:0] CE_INJ_CTRL = 12'h084;
localparam logic [11:0] CE_INJ_MATCH = 12'h088;
localparam logic [11:0] CE_INJ_MATCH_MASK = 12'h08c;
localparam logic [11:0] CE_INJ_NTH = 12'h090;
localparam logic [11:0] CE_INJ_FOLD_FLIP = 12'h09c;
localparam logic [11:0] CE_INJ_MASK0 = 12'h0a0;
localparam logic [31:0] CE_KEY1 = 32'h494E4A31;
localparam logic [31:0] CE_KEY2 = 32'h494E4A32;
localparam int CE_MASK_REGS = 9;
localparam int CE_HARD_N = 8;
// read-return fault, armed, with the port bits at 16
localparam logic [31:0] CE_RETURN = 32'h8000_0001;

class sk_tests_cov_errlog extends sk_tb_steps;

task automatic ce_unlock();
  if (inj_strap !== 1'b1) begin
    @(negedge clk);
    inj_strap = 1'b1;
    repeat (12) @(posedge clk);
  end
  apb_wr(CE_INJ_KEY, CE_KEY1);
  apb_wr(CE_INJ_KEY, CE_KEY2);
endtask

// A read-return fault decodes its word against the fold address XOR the fold mask, and its event
// carries that address. With a mask of bank bit 0, a read of word a with the fault reports an event
// at word b of the neighbouring bank. Word b has a stuck data bit, is in the repeat list and has
// been rewritten, so a read of b on another port accepted in the same cycle as the read of a makes
// a second hard fault at b in the same decode cycle. The list holds b once. The faulted read goes
// to port INJ_PORT (1 by default) and the read of b to the other of ports 0 and 1.
task automatic t_hard_two_lanes();
  longint            a;
  longint            b;
  int                i;
  int                n;
  logic [DATA_W-1:0] d;
  logic [31:0]       v;
  logic [31:0]       c0;
  int                pi;
  int                pr;
  int                twice;
  if (!$value$plusargs("INJ_PORT=%d", pi)) pi = 1;
  pr = 1 - pi;
  twice = 0;
  start_all();
  b = u_model.word_at(2 % BANKS, 9);
  a = u_model.word_at((2 % BANKS) ^ 1, 9);
  n_checks++;
  if ((fold_of_word(a) ^ fold_of_word(b)) !== 32'h1)
    `SK_ERR(("cov_hard_two_lanes: fold addresses 0x%0h and 0x%0h differ in more than bank bit 0",
             fold_of_word(a), fold_of_word(b)));
  i = 77;
  d = rand_data();
  write_word(0, 1, b, d);
  write_word(1, 1, a, rand_data());
  quiesce();
  stick_data_bit(b, i);
  read_one(1, b);
  check_log();

  ce_unlock();
  for (int k = 0; k < CE_MASK_REGS; k++) apb_wr(CE_INJ_MASK0 + 12'(4 * k), 32'h0);
  apb_wr(CE_INJ_FOLD_FLIP, 32'h1);
  apb_wr(CE_INJ_MATCH, fold_of_word(a));
  apb_wr(CE_INJ_MATCH_MASK, (32'h1 << WORD_W) - 1);
  apb_wr(CE_INJ_NTH, 32'h1);
  // A hard fault from each read when both are accepted in one cycle, else one from the first.
  // The model does not place two events at one address in one cycle, so the count is checked
  // against both outcomes here and the bound checker of the error log checks the rest.
  for (int r = 0; r < 4; r++) begin
    logic [DATA_W-1:0] w;
    w = rand_data();
    w[i] = d[i];
    write_word(0, 2, b, w);
    quiesce();
    apb_rd(CE_HARD_COUNT, c0);
    apb_wr(CE_INJ_CTRL, CE_RETURN | (32'h1 << (16 + pi)));
    read_word(pi, 3, a);
    read_word(pr, 3, b);
    quiesce();
    apb_rd(CE_HARD_COUNT, v);
    n_checks++;
    if (v - c0 != 1 && v - c0 != 2)
      `SK_ERR(("cov_hard_two_lanes: HARD_COUNT went from %0d to %0d on two reads of one listed word",
               c0, v));
    if (v - c0 == 2) twice++;
  end
  apb_wr(CE_INJ_CTRL, 32'h0);
  apb_wr(CE_INJ_KEY, 32'h0);
  quiesce();

  apb_rd(CE_HARD_INFO, v);
  n = 0;
  for (int k = 0; k < CE_HARD_N; k++) begin
    apb_rd(REG_HARD_ENTRY0 + 12'(4 * k), v);
    if (v[31] === 1'b1 && v[WORD_W-1:0] == fold_of_word(b)) n++;
  end
  n_checks++;
  if (n != 1)
    `SK_ERR(("cov_hard_two_lanes: the hard-fault list holds word 0x%0h %0d times, expected once", b,
             n));
  check_log();
  unstick_all();
  summary = $sformatf("read-return faults with a fold mask on port %0d report hard faults at a rewritten listed word read on port %0d, two hard faults in one cycle in %0d of 4 attempts",
                      pi, pr, twice);
endtask

task automatic t_dispatch_cov_errlog(input string name, inout bit found);
  case (name)
    "cov_hard_two_lanes", "cov_hard_two_lanes_low": t_hard_two_lanes();
    default: return;
  endcase
  found = 1;
endtask

endclass
