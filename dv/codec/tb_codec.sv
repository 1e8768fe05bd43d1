`timescale 1ns / 1ps

module tb_codec;

  parameter GF_M = 9;
  parameter ECC_T = 2;
  parameter DATA_W = 256;
  parameter FOLD_W = 17;

  localparam TAG_W = 16;
  localparam CHECK_W = GF_M * ECC_T;
  localparam STORED_W = DATA_W + CHECK_W + 1;
  localparam SYN_W = CHECK_W + 1;
  // full and fast output latencies of the microarchitecture's decoder stage table
  localparam DEC_LAT = 8;
  localparam FAST_LAT = 1;
  localparam MAX_VEC = 65536;
  localparam WATCHDOG = 400000;

  logic clk;
  logic rst_n;

  // vectors of one file
  logic [DATA_W-1:0] vec_data[MAX_VEC];
  logic [FOLD_W-1:0] vec_fold[MAX_VEC];
  logic vec_poison[MAX_VEC];
  logic [STORED_W-1:0] vec_code[MAX_VEC];
  logic [STORED_W-1:0] vec_err[MAX_VEC];
  logic [FOLD_W-1:0] vec_fold_err[MAX_VEC];
  logic [2:0] vec_status[MAX_VEC];
  logic [1:0] vec_count[MAX_VEC];
  logic [DATA_W-1:0] vec_data_out[MAX_VEC];
  logic [SYN_W-1:0] vec_syn[MAX_VEC];
  int vec_cycle[MAX_VEC];
  int vec_total;

  // encoder
  logic [DATA_W-1:0] enc_data;
  logic [FOLD_W-1:0] enc_fold;
  logic enc_poison;
  logic [STORED_W-1:0] enc_code;

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_enc (
      .enc_data  (enc_data),
      .enc_fold  (enc_fold),
      .enc_poison(enc_poison),
      .enc_code  (enc_code)
  );

  // decoder
  logic dec_in_valid;
  logic [STORED_W-1:0] dec_in_code;
  logic [FOLD_W-1:0] dec_in_fold;
  logic [TAG_W-1:0] dec_in_tag;
  logic dec_fast_valid;
  logic [DATA_W-1:0] dec_fast_data;
  logic [TAG_W-1:0] dec_fast_tag;
  logic dec_out_valid;
  logic [2:0] dec_out_status;
  logic [1:0] dec_out_count;
  logic [DATA_W-1:0] dec_out_data;
  logic [STORED_W-1:0] dec_out_raw;
  logic [SYN_W-1:0] dec_out_syndrome;
  logic [FOLD_W-1:0] dec_out_fold;
  logic [TAG_W-1:0] dec_out_tag;
  logic [CHECK_W+FOLD_W-1:0] dec_out_roots;

  sk_bch_dec #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W),
      .TAG_W (TAG_W)
  ) u_dec (
      .clk             (clk),
      .rst_n           (rst_n),
      .dec_in_valid    (dec_in_valid),
      .dec_in_code     (dec_in_code),
      .dec_in_fold     (dec_in_fold),
      .dec_in_tag      (dec_in_tag),
      .dec_fast_valid  (dec_fast_valid),
      .dec_fast_data   (dec_fast_data),
      .dec_fast_tag    (dec_fast_tag),
      .dec_out_valid   (dec_out_valid),
      .dec_out_status  (dec_out_status),
      .dec_out_count   (dec_out_count),
      .dec_out_data    (dec_out_data),
      .dec_out_raw     (dec_out_raw),
      .dec_out_syndrome(dec_out_syndrome),
      .dec_out_fold    (dec_out_fold),
      .dec_out_tag     (dec_out_tag),
      .dec_out_roots   (dec_out_roots)
  );

  bind sk_bch_dec sk_bch_dec_chk #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W),
      .TAG_W (TAG_W)
  ) u_dec_chk (
      .clk             (clk),
      .rst_n           (rst_n),
      .dec_in_valid    (dec_in_valid),
      .dec_in_code     (dec_in_code),
      .dec_in_fold     (dec_in_fold),
      .dec_in_tag      (dec_in_tag),
      .dec_fast_valid  (dec_fast_valid),
      .dec_fast_data   (dec_fast_data),
      .dec_fast_tag    (dec_fast_tag),
      .dec_out_valid   (dec_out_valid),
      .dec_out_status  (dec_out_status),
      .dec_out_count   (dec_out_count),
      .dec_out_data    (dec_out_data),
      .dec_out_raw     (dec_out_raw),
      .dec_out_syndrome(dec_out_syndrome),
      .dec_out_fold    (dec_out_fold),
      .dec_out_tag     (dec_out_tag)
  );

  int passed;
  int failed;
  int cycles;
  int next_out;
  int fast_seen;
  int fast_expected;
  int tag_floor;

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

  task automatic fail(input string what, input int index);
    failed++;
    if (failed < 20) $error("vector %0d: %s", index, what);
  endtask

  // full path in order, fast path for zero syndromes only
  always @(negedge clk) begin
    if (rst_n && dec_out_valid) begin
      int index;
      index = int'(dec_out_tag);
      if (index != next_out) fail("output out of order", index);
      next_out = index + 1;
      if (cycles - vec_cycle[index] != DEC_LAT)
        fail($sformatf("full output after %0d cycles", cycles - vec_cycle[index]), index);
      if (dec_out_status != vec_status[index]) begin
        fail($sformatf("status %0d, expected %0d", dec_out_status, vec_status[index]), index);
      end else if (dec_out_count != vec_count[index]) begin
        fail($sformatf("count %0d, expected %0d", dec_out_count, vec_count[index]), index);
      end else if (dec_out_data != vec_data_out[index]) begin
        fail("data", index);
      end else if (dec_out_syndrome != vec_syn[index]) begin
        fail($sformatf("syndrome %h, expected %h", dec_out_syndrome, vec_syn[index]), index);
      end else if (dec_out_raw != (vec_code[index] ^ vec_err[index])) begin
        fail("raw word", index);
      end else if (dec_out_fold != (vec_fold[index] ^ vec_fold_err[index])) begin
        fail("fold", index);
      end else begin
        passed++;
      end
    end
    if (rst_n && dec_fast_valid) begin
      int index;
      index = int'(dec_fast_tag);
      fast_seen++;
      if (index < tag_floor) fail("fast output of a word dropped by reset", index);
      if (cycles - vec_cycle[index] != FAST_LAT)
        fail($sformatf("fast output after %0d cycles", cycles - vec_cycle[index]), index);
      if (vec_syn[index] != '0) fail("fast path for a nonzero syndrome", index);
      if (dec_fast_data != vec_data[index]) fail("fast data", index);
    end
  end

  task automatic load(input string path);
    int fd;
    int got;
    vec_total = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", path);
    end
    while (!$feof(
        fd
    ) && vec_total < MAX_VEC) begin
      got = $fscanf(
          fd,
          "%h %h %h %h %h %h %h %h %h %h\n",
          vec_data[vec_total],
          vec_fold[vec_total],
          vec_poison[vec_total],
          vec_code[vec_total],
          vec_err[vec_total],
          vec_fold_err[vec_total],
          vec_status[vec_total],
          vec_count[vec_total],
          vec_data_out[vec_total],
          vec_syn[vec_total]
      );
      if (got == 10) vec_total++;
      else if (got > 0) $fatal(1, "%s: bad line after vector %0d", path, vec_total);
    end
    if (!$feof(fd)) $fatal(1, "%s holds more than %0d vectors", path, MAX_VEC);
    $fclose(fd);
    if (vec_total == 0) $fatal(1, "%s holds no vectors", path);
  endtask

  // encode check, then the received word into the decoder
  task automatic drive(input int i);
    enc_data   = vec_data[i];
    enc_fold   = vec_fold[i];
    enc_poison = vec_poison[i];
    #0.1;
    if (enc_code != vec_code[i]) fail("encoder", i);
    if (vec_syn[i] == '0) fast_expected++;
    dec_in_valid = 1'b1;
    dec_in_code  = vec_code[i] ^ vec_err[i];
    dec_in_fold  = vec_fold[i] ^ vec_fold_err[i];
    dec_in_tag   = TAG_W'(i);
    vec_cycle[i] = cycles;
  endtask

  // reset in mid-traffic drops the words in flight, and a word offered in the first cycle after
  // release is decoded
  task automatic run_reset();
    int index;
    index = 0;
    for (int round = 0; round < 16; round++) begin
      int lead;
      lead = 1 + $urandom_range(DEC_LAT + 4);
      next_out = index;
      repeat (lead) begin
        @(negedge clk);
        drive(index);
        index++;
      end
      @(negedge clk);
      rst_n = 1'b0;
      #0.2;
      if (dec_out_valid || dec_fast_valid) fail("valid output in reset", index);
      tag_floor = index + 1;
      next_out  = index + 1;
      drive(index);
      index++;
      @(negedge clk);
      rst_n = 1'b1;
      repeat (3) begin
        drive(index);
        index++;
        @(negedge clk);
      end
      dec_in_valid = 1'b0;
      repeat (DEC_LAT + 2) @(negedge clk);
      if (next_out != index)
        fail($sformatf(
             "%0d outputs after reset, expected %0d", next_out - tag_floor, index - tag_floor),
             index);
      tag_floor = 0;
    end
    $display("reset in mid-traffic: 16 rounds");
  endtask

  // every vector of a file, with random idle cycles
  task automatic run_file(input string path);
    load(path);
    next_out = 0;
    fast_seen = 0;
    fast_expected = 0;
    for (int i = 0; i < vec_total; i++) begin
      @(negedge clk);
      while ($urandom_range(
          9
      ) == 0) begin
        dec_in_valid = 1'b0;
        @(negedge clk);
      end
      drive(i);
    end
    @(negedge clk);
    dec_in_valid = 1'b0;
    repeat (DEC_LAT + 2) @(negedge clk);
    if (next_out != vec_total) fail($sformatf("%0d of %0d outputs", next_out, vec_total), 0);
    if (fast_seen != fast_expected)
      fail($sformatf("%0d fast outputs, expected %0d", fast_seen, fast_expected), 0);
    $display("%s: %0d vectors", path, vec_total);
  endtask

  initial begin
    string dir;
    string sweep;
    passed = 0;
    failed = 0;
    cycles = 0;
    tag_floor = 0;
    rst_n = 1'b0;
    dec_in_valid = 1'b0;
    dec_in_code = '0;
    dec_in_fold = '0;
    dec_in_tag = '0;
    enc_data = '0;
    enc_fold = '0;
    enc_poison = 1'b0;
    if (!$value$plusargs("vectors=%s", dir)) $fatal(1, "no +vectors=DIR");
    // the full single and double sweep replaces the random one when asked for
    if (!$value$plusargs("sweep=%s", sweep)) sweep = "sweep";
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    run_file({dir, "/directed.hex"});
    run_file({dir, "/", sweep, ".hex"});
    run_reset();
    $display("tb_codec: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_codec failed");
    $finish;
  end

endmodule
