module sk_bank_chk #(
    parameter DATA_W     = 256,
    parameter ECC_T      = 2,
    parameter GF_M       = 9,
    parameter BANK_W     = 4,
    parameter BANK_IDX   = 0,
    parameter ROW_W      = 13,
    parameter REQ_W      = 4,
    parameter TAG_W      = 12,
    parameter STORED_W   = 275,
    parameter PORTS      = 4,
    parameter SPARE_ROWS = 4,
    parameter SPARE_W    = 2,
    parameter TAG_FLIP   = 6,
    parameter TAG_REPAIR = 7,
    parameter TAG_SPARE  = 8,
    parameter TAG_REMAP  = 11
) (
    input                        clk,
    input                        rst_n,
    input                        bk_in_valid,
    input                        bk_in_we,
    input [           ROW_W-1:0] bk_in_row,
    input [        STORED_W-1:0] bk_in_code,
    input [           REQ_W-1:0] bk_in_src,
    input [           TAG_W-1:0] bk_in_tag,
    input                        fill_valid,
    input [           ROW_W-1:0] fill_row,
    input                        bk_addr_flip_en,
    input                        bk_clk_en,
    input                        bk_sram_clk,
    input                        bk_out_valid,
    input [           REQ_W-1:0] bk_out_src,
    input [           TAG_W-1:0] bk_out_tag,
    input [        STORED_W-1:0] bk_out_code,
    input [           ROW_W-1:0] bk_out_row,
    input [      SPARE_ROWS-1:0] bk_map_valid,
    input [SPARE_ROWS*ROW_W-1:0] bk_map_row,
    input [      SPARE_ROWS-1:0] bk_map_par,
    input                        bk_map_perr,
    // fill word and the macro's read data in logical order, from inside the bank
    input [        STORED_W-1:0] bk_fill_code,
    input [        STORED_W-1:0] bk_rd_code,
    // spare array port
    input                        bk_spare_ce,
    input                        bk_spare_we,
    input [         SPARE_W-1:0] bk_spare_addr,
    input [        STORED_W-1:0] bk_spare_wdata
);

  localparam READ_LAT = 3;
  localparam [REQ_W-1:0] SRC_RMW = 2 * PORTS;
  localparam [REQ_W-1:0] SRC_SCRUB = 2 * PORTS + 1;
  localparam [ROW_W-1:0] SPARE_LAST = SPARE_ROWS - 1;

  wire read_in = bk_in_valid && !bk_in_we;

  // the crossbar never grants a bank that fills
  a_fill_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill_valid && bk_in_valid));

  // the macro edge after the input register must be enabled
  a_clock_on :
  assert property (@(posedge clk) disable iff (!rst_n) (bk_in_valid || fill_valid) |=> bk_clk_en);

  // the macro sees a clock edge only where the gate was enabled, so a bank in retention, whose
  // enable is low, leaves its macro unclocked
  a_clock_gated :
  assert property (@(posedge bk_sram_clk) disable iff (!rst_n) bk_clk_en);

  // fixed read latency, one output per read, the flip enable of the macro cycle in the tag; the
  // served-by-spare bit is checked with the lookup below
  a_read_out :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_in |-> ##READ_LAT (bk_out_valid && bk_out_src == $past(
      bk_in_src, READ_LAT
  ) && (bk_out_tag & ~(TAG_W'(1) << TAG_REMAP)) == ($past(
      bk_in_tag, READ_LAT
  ) | (TAG_W'($past(
      bk_addr_flip_en, READ_LAT - 1
  )) << TAG_FLIP)) && bk_out_row == $past(
      bk_in_row, READ_LAT
  )));

  a_out_from_read :
  assert property (@(posedge clk) disable iff (!rst_n) bk_out_valid |-> $past(read_in, READ_LAT));

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {bk_out_valid, bk_clk_en, fill_valid, bk_in_valid, bk_map_valid, bk_map_perr}
  ));

  a_out_known :
  assert property (@(posedge clk) disable iff (!rst_n) bk_out_valid |-> !$isunknown(
      {bk_out_src, bk_out_tag, bk_out_row}
  ));

  // the access in the input register stage, as seen at the ports
  logic                acc_valid_q;
  logic                acc_we_q;
  logic                acc_fill_q;
  logic                acc_inst_q;
  logic                acc_init_q;
  logic [   ROW_W-1:0] acc_row_q;
  logic [STORED_W-1:0] acc_code_q;
  logic [   REQ_W-1:0] acc_src_q;
  logic [ SPARE_W-1:0] acc_spare_q;
  logic                init_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_valid_q <= 1'b0;
      acc_we_q    <= 1'b0;
      acc_fill_q  <= 1'b0;
      acc_inst_q  <= 1'b0;
      acc_init_q  <= 1'b0;
      init_q      <= 1'b1;
    end else begin
      acc_valid_q <= fill_valid || bk_in_valid;
      acc_we_q <= fill_valid || (bk_in_valid && bk_in_we);
      acc_fill_q <= fill_valid;
      acc_inst_q  <= !fill_valid && bk_in_valid && bk_in_we && bk_in_src == SRC_RMW &&
          bk_in_tag[TAG_REPAIR];
      acc_init_q <= fill_valid && init_q && fill_row <= SPARE_LAST;
      if (fill_valid && fill_row == SPARE_LAST) init_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    acc_row_q   <= fill_valid ? fill_row : bk_in_row;
    acc_code_q  <= fill_valid ? bk_fill_code : bk_in_code;
    acc_src_q   <= bk_in_src;
    acc_spare_q <= bk_in_tag[TAG_SPARE+:SPARE_W];
  end

  // lookup of that access in the entries, lowest first
  logic               look_hit;
  logic [SPARE_W-1:0] look_idx;
  logic               map_dup;
  logic               map_bad;

  always_comb begin
    look_hit = 1'b0;
    look_idx = '0;
    map_dup  = 1'b0;
    map_bad  = 1'b0;
    for (int s = SPARE_ROWS - 1; s >= 0; s--) begin
      if (bk_map_valid[s] && bk_map_row[s*ROW_W+:ROW_W] == acc_row_q) begin
        look_hit = 1'b1;
        look_idx = SPARE_W'(s);
      end
      map_bad = map_bad || (bk_map_par[s] != ^{bk_map_valid[s], bk_map_row[s*ROW_W+:ROW_W]});
      for (int t = s + 1; t < SPARE_ROWS; t++) begin
        if (bk_map_valid[s] && bk_map_valid[t] &&
            bk_map_row[s*ROW_W+:ROW_W] == bk_map_row[t*ROW_W+:ROW_W])
          map_dup = 1'b1;
      end
    end
  end

  wire look_read = acc_valid_q && !acc_we_q && look_hit;
  wire look_write = acc_we_q && !acc_init_q && !acc_inst_q && look_hit;

  // a read that a valid entry served is marked in its output tag
  a_read_remap :
  assert property (@(posedge clk) disable iff (!rst_n)
                   bk_out_valid |-> bk_out_tag[TAG_REMAP] == $past(
      look_read, READ_LAT - 1
  ));

  // no row is valid in two entries, as the block installs only rows that have none
  a_map_unique :
  assert property (@(posedge clk) disable iff (!rst_n) !map_dup);

  // an install takes an empty entry and fills it in the same cycle
  a_install_empty :
  assert property (@(posedge clk) disable iff (!rst_n) acc_inst_q |-> !bk_map_valid[acc_spare_q]);

  a_install_sets :
  assert property (@(posedge clk) disable iff (!rst_n) acc_inst_q |=> bk_map_valid[$past(
      acc_spare_q
  )] && bk_map_row[$past(
      acc_spare_q
  )*ROW_W+:ROW_W] == $past(
      acc_row_q
  ) && bk_map_par[$past(
      acc_spare_q
  )] == ~^$past(
      acc_row_q
  ));

  // one spare access a cycle: reset poison, install or lookup hit
  a_spare_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {acc_init_q, acc_inst_q, acc_valid_q && look_hit}
  ));

  // a parity mismatch of an entry is flagged within 2 cycles, and only then
  a_perr_set :
  assert property (@(posedge clk) disable iff (!rst_n) map_bad |-> ##[1:2] bk_map_perr);

  a_perr_cause :
  assert property (@(posedge clk) disable iff (!rst_n) bk_map_perr |-> $past(map_bad));

  // poison word of an empty entry's row {0, bank}, encoded apart from the bank
  localparam [BANK_W-1:0] BANK_NUM = BANK_IDX;
  wire [STORED_W-1:0] empty_poison;

  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(ROW_W + BANK_W)
  ) u_poison_enc (
      .enc_data  ({DATA_W{1'b0}}),
      .enc_fold  ({{ROW_W{1'b0}}, BANK_NUM}),
      .enc_poison(1'b1),
      .enc_code  (empty_poison)
  );

  // The reset fill writes that word into the spare of its row, and no other write reaches the
  // spare of an entry that is not valid, so the spare of every empty entry keeps it.
  a_spare_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      acc_init_q |-> bk_spare_ce && bk_spare_we && bk_spare_addr == acc_row_q[SPARE_W-1:0] &&
      bk_spare_wdata == empty_poison);

  a_spare_empty_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      bk_spare_ce && bk_spare_we && !acc_init_q && !acc_inst_q |-> bk_map_valid[bk_spare_addr]);

  // last word written to each entry's spare since its install
  logic [  STORED_W-1:0] shadow_q       [SPARE_ROWS];
  logic [SPARE_ROWS-1:0] shadow_known_q;
  logic                  spare_chk_s5;
  logic [  STORED_W-1:0] spare_word_s5;
  logic                  macro_rd_s5;
  logic                  spare_chk_out;
  logic [  STORED_W-1:0] spare_word_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_known_q <= '0;
      spare_chk_s5   <= 1'b0;
      macro_rd_s5    <= 1'b0;
      spare_chk_out  <= 1'b0;
    end else begin
      if (acc_init_q) begin
        shadow_known_q[acc_row_q[SPARE_W-1:0]] <= 1'b0;
      end else if (acc_inst_q) begin
        shadow_known_q[acc_spare_q] <= 1'b1;
        shadow_q[acc_spare_q]       <= acc_code_q;
      end else if (look_write) begin
        shadow_known_q[look_idx] <= 1'b1;
        shadow_q[look_idx]       <= acc_code_q;
      end
      spare_chk_s5 <= look_read && shadow_known_q[look_idx];
      spare_word_s5 <= shadow_q[look_idx];
      macro_rd_s5 <= acc_valid_q && !acc_we_q && !look_hit;
      spare_chk_out <= spare_chk_s5;
      spare_word_out <= spare_word_s5;
    end
  end

  // a read of a remapped row returns the last word written to that row
  a_spare_read :
  assert property (@(posedge clk) disable iff (!rst_n) spare_chk_out |-> bk_out_valid &&
      bk_out_code == spare_word_out);

  // a row without a valid entry reads the macro
  a_macro_read :
  assert property (@(posedge clk) disable iff (!rst_n) macro_rd_s5 |=> bk_out_valid &&
      bk_out_code == $past(
      bk_rd_code
  ));

  // lookup hits by access kind
  localparam int K_PORT_READ = 0;
  localparam int K_PORT_WRITE = 1;
  localparam int K_RMW_READ = 2;
  localparam int K_RMW_WRITE = 3;
  localparam int K_PATROL_READ = 4;
  localparam int K_PATROL_WRITE = 5;
  localparam int K_FILL = 6;
  localparam int K_INSTALL = 7;

  covergroup cg_lookup_hit with function sample (int kind);
    cp_lookup_hit: coverpoint kind {
      bins port_read = {K_PORT_READ};
      bins port_write = {K_PORT_WRITE};
      bins rmw_read = {K_RMW_READ};
      bins rmw_write = {K_RMW_WRITE};
      bins patrol_read = {K_PATROL_READ};
      bins patrol_write = {K_PATROL_WRITE};
      bins fill = {K_FILL};
      bins install = {K_INSTALL};
    }
  endgroup

  cg_lookup_hit cov_lookup_hit = new;

  // samples start after a clock edge in reset, not in the random state before the first reset
  bit cov_on = 1'b0;
  always @(posedge clk) if (!rst_n) cov_on <= 1'b1;

  always @(posedge clk) begin
    if (rst_n && cov_on && acc_valid_q) begin
      if (acc_inst_q) cov_lookup_hit.sample(K_INSTALL);
      else if (look_hit) begin
        if (acc_fill_q) cov_lookup_hit.sample(K_FILL);
        else if (acc_src_q < PORTS) cov_lookup_hit.sample(K_PORT_READ);
        else if (acc_src_q < 2 * PORTS) cov_lookup_hit.sample(K_PORT_WRITE);
        else if (acc_src_q == SRC_RMW) cov_lookup_hit.sample(acc_we_q ? K_RMW_WRITE : K_RMW_READ);
        else if (acc_src_q == SRC_SCRUB)
          cov_lookup_hit.sample(acc_we_q ? K_PATROL_WRITE : K_PATROL_READ);
      end
    end
  end

endmodule

bind sk_bank sk_bank_chk #(
    .DATA_W    (DATA_W),
    .ECC_T     (ECC_T),
    .GF_M      (GF_M),
    .BANK_W    (BANK_W),
    .BANK_IDX  (BANK_IDX),
    .ROW_W     (ROW_W),
    .REQ_W     (REQ_W),
    .TAG_W     (TAG_W),
    .STORED_W  (STORED_W),
    .PORTS     (PORTS),
    .SPARE_ROWS(SPARE_ROWS),
    .SPARE_W   (SPARE_W),
    .TAG_FLIP  (TAG_FLIP),
    .TAG_REPAIR(TAG_REPAIR),
    .TAG_SPARE (TAG_SPARE),
    .TAG_REMAP (TAG_REMAP)
) u_bank_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .bk_in_valid    (bk_in_valid),
    .bk_in_we       (bk_in_we),
    .bk_in_row      (bk_in_row),
    .bk_in_code     (bk_in_code),
    .bk_in_src      (bk_in_src),
    .bk_in_tag      (bk_in_tag),
    .fill_valid     (fill_valid),
    .fill_row       (fill_row),
    .bk_addr_flip_en(bk_addr_flip_en),
    .bk_clk_en      (bk_clk_en),
    .bk_sram_clk    (bk_sram_clk),
    .bk_out_valid   (bk_out_valid),
    .bk_out_src     (bk_out_src),
    .bk_out_tag     (bk_out_tag),
    .bk_out_code    (bk_out_code),
    .bk_out_row     (bk_out_row),
    .bk_map_valid   (bk_map_valid),
    .bk_map_row     (bk_map_row),
    .bk_map_par     (bk_map_par),
    .bk_map_perr    (bk_map_perr),
    .bk_fill_code   (bk_fill_code),
    .bk_rd_code     (bk_rd_code),
    .bk_spare_ce    (bk_spare_ce),
    .bk_spare_we    (bk_spare_we),
    .bk_spare_addr  (bk_spare_addr),
    .bk_spare_wdata (bk_spare_wdata)
);
