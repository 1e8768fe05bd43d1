`timescale 1ns / 1ps

module tb_codec_fv;

  parameter GF_M = 5;
  parameter ECC_T = 2;
  parameter DATA_W = 16;
  parameter FOLD_W = 4;
  parameter CYCLES = 40000;

  localparam ERR_W = DATA_W + GF_M * ECC_T + 1 + FOLD_W;
  localparam WATCHDOG = CYCLES + 20000;

  logic clk;
  logic rst_n;
  logic fv_valid;
  logic [DATA_W-1:0] fv_data;
  logic [FOLD_W-1:0] fv_fold;
  logic fv_poison;
  logic [ERR_W-1:0] fv_error;

  sk_bch_fv #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_fv (
      .clk      (clk),
      .rst_n    (rst_n),
      .fv_valid (fv_valid),
      .fv_data  (fv_data),
      .fv_fold  (fv_fold),
      .fv_poison(fv_poison),
      .fv_error (fv_error)
  );

  bind sk_bch_fv sk_bch_fv_chk #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_fv_chk (
      .clk           (clk),
      .rst_n         (rst_n),
      .fv_check      (fv_check),
      .fv_was_poison (fv_was_poison),
      .fv_weight     (fv_weight),
      .fv_fold_flip  (fv_fold_flip),
      .fv_sent       (fv_sent),
      .dec_out_valid (dec_out_valid),
      .dec_out_status(dec_out_status),
      .dec_out_count (dec_out_count),
      .dec_out_data  (dec_out_data)
  );

  `include "sk_bch.vh"
  `include "sk_bch_tables.vh"

  localparam [63:0] POISON_SYN_FULL = sk_bch_pattern_syn(
      GF_M, ECC_T, DATA_W, sk_poison_pattern(GF_M, ECC_T, DATA_W)
  );
  localparam [BCH_SYN_W-1:0] POISON_SYN = POISON_SYN_FULL[BCH_SYN_W-1:0];

  // every encoder input against the syndrome, which the proof takes for granted
  logic [DATA_W-1:0] sweep_data;
  logic [FOLD_W-1:0] sweep_fold;
  logic sweep_poison;
  logic [BCH_STORED_W-1:0] sweep_code;
  logic [BCH_SYN_W-1:0] sweep_syn;

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_sweep_enc (
      .enc_data  (sweep_data),
      .enc_fold  (sweep_fold),
      .enc_poison(sweep_poison),
      .enc_code  (sweep_code)
  );

  sk_bch_syn #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_sweep_syn (
      .syn_code (sweep_code),
      .syn_fold (sweep_fold),
      .syn_value(sweep_syn)
  );

  int cycles;
  int checked[2][8];
  int sweep_bad;

  task automatic sweep_encoder();
    sweep_bad = 0;
    for (longint word = 0; word < (longint'(1) << (DATA_W + FOLD_W + 1)); word++) begin
      {sweep_poison, sweep_fold, sweep_data} = (DATA_W + FOLD_W + 1)'(word);
      #0.01;
      if (sweep_syn != (sweep_poison ? POISON_SYN : '0) || sweep_code[DATA_W-1:0] != sweep_data) begin
        sweep_bad++;
      end
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // watchdog
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) begin
      $error("watchdog after %0d cycles", cycles);
      $finish;
    end
  end

  always @(negedge clk) begin
    if (u_fv.fv_check) checked[u_fv.fv_was_poison][u_fv.fv_weight]++;
  end

  // random word, poison flag and error of weight 0 to t + 1
  task automatic drive_random();
    int weight;
    int position;
    fv_valid  = ($urandom_range(9) != 0);
    fv_data   = DATA_W'($urandom());
    fv_fold   = FOLD_W'($urandom());
    fv_poison = ($urandom_range(3) == 0);
    fv_error  = '0;
    weight    = fv_poison ? $urandom_range(1) : $urandom_range(ECC_T + 1);
    while ($countones(
        fv_error
    ) < weight) begin
      position = $urandom_range(ERR_W - 1);
      fv_error[position] = 1'b1;
    end
  endtask

  initial begin
    int missing;
    int passed;
    cycles = 0;
    rst_n = 1'b0;
    fv_valid = 1'b0;
    fv_data = '0;
    fv_fold = '0;
    fv_poison = 1'b0;
    fv_error = '0;
    sweep_encoder();
    $display("tb_codec_fv: every encoder input swept, %0d off the code", sweep_bad);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      drive_random();
    end
    @(negedge clk);
    fv_valid = 1'b0;
    repeat (20) @(negedge clk);
    // every property was exercised
    missing = 0;
    for (int weight = 0; weight <= ECC_T + 1; weight++) if (checked[0][weight] == 0) missing++;
    if (checked[1][0] == 0 || checked[1][1] == 0) missing++;
    $display("tb_codec_fv: plain by weight %p, poison %0d and %0d", checked[0], checked[1][0],
             checked[1][1]);
    if (missing != 0) $error("%0d property classes never checked", missing);
    if (sweep_bad != 0) $error("%0d encoder inputs off the code", sweep_bad);
    passed = 0;
    if (missing == 0) passed++;
    if (sweep_bad == 0) passed++;
    $display("tb_codec_fv: %0d passed, %0d failed", passed, 2 - passed);
    $finish;
  end

endmodule
