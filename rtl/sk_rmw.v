module sk_rmw #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    /* verilator lint_off UNUSEDPARAM */
    // top parameter set, kept on every module
    parameter ID_W   = 6,
    parameter ADDR_W = 32
    /* verilator lint_on UNUSEDPARAM */
) (
    clk,
    rst_n,
    in_port_valid,
    in_port_ready,
    in_port_word,
    in_port_bank,
    in_port_data,
    in_port_strb,
    in_port_tag,
    in_scrub_valid,
    in_scrub_ready,
    in_scrub_word,
    in_scrub_bank,
    in_inj_valid,
    in_inj_ready,
    in_inj_word,
    in_inj_bank,
    in_inj_mask,
    in_rep_valid,
    in_rep_ready,
    in_rep_word,
    in_rep_bank,
    in_rep_spare,
    bank_run,
    lock_valid,
    lock_word,
    lock_wait,
    xb_acc_valid,
    xb_acc_bank,
    rmw_req,
    rmw_gnt,
    rmw_acc_valid,
    rmw_acc_bank,
    rmw_acc_we,
    rmw_acc_row,
    rmw_acc_code,
    rmw_acc_tag,
    rmw_ln_valid,
    rmw_ln_status,
    rmw_ln_data,
    rmw_ln_raw,
    rmw_ln_tag,
    rmw_ln_fault,
    done_valid,
    done_tag,
    done_err,
    rep_done_valid,
    rep_done_outcome,
    haz_bank_busy
);

  `include "sk_params.vh"
  `include "sk_hash.vh"

  // intake sources: the ports, then scrub write-back, stored injection and repair
  localparam NSRC = PORTS + 3;
  localparam SRC_SCRUB = PORTS;
  localparam SRC_INJ = PORTS + 1;
  localparam SRC_REP = PORTS + 2;
  localparam PORT_W = (PORTS > 1) ? $clog2(PORTS) : 1;

  // entry kinds
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_PART = 2'd0;
  localparam [KIND_W-1:0] KIND_SCRUB = 2'd1;
  localparam [KIND_W-1:0] KIND_INJ = 2'd2;
  localparam [KIND_W-1:0] KIND_REP = 2'd3;

  // entry states
  localparam ST_W = 3;
  localparam [ST_W-1:0] ST_FREE = 3'd0;
  localparam [ST_W-1:0] ST_RREQ = 3'd1;
  localparam [ST_W-1:0] ST_RWAIT = 3'd2;
  localparam [ST_W-1:0] ST_MERGE = 3'd3;
  localparam [ST_W-1:0] ST_WREQ = 3'd4;
  localparam [ST_W-1:0] ST_REL = 3'd5;
  localparam [ST_W-1:0] ST_BAR = 3'd6;

  // entry data array: {parity, payload}; payload is {strobes, data} or the injection mask
  localparam PAR_N = 8;
  localparam PART_W = DATA_W + STRB_W;
  localparam PAY_W = (PART_W > STORED_W) ? PART_W : STORED_W;
  localparam RF_W = PAY_W + PAR_N;

  // arrays are cut by width so that no flop array holds more than 4096 bits
  localparam RF_MAX_BITS = 4096;
  localparam DATA_TILES = (RF_W * HAZ_N + RF_MAX_BITS - 1) / RF_MAX_BITS;
  localparam DATA_TILE_W = (RF_W + DATA_TILES - 1) / DATA_TILES;
  localparam DATA_PAD_W = DATA_TILES * DATA_TILE_W;
  localparam CODE_TILES = (STORED_W * HAZ_N + RF_MAX_BITS - 1) / RF_MAX_BITS;
  localparam CODE_TILE_W = (STORED_W + CODE_TILES - 1) / CODE_TILES;
  localparam CODE_PAD_W = CODE_TILES * CODE_TILE_W;

  // spare numbers and copy outcomes of repair entries
  localparam ENT_SPARE_W = HAZ_N * TAG_SPARE_W;
  localparam ENT_OUT_W = HAZ_N * RP_OUT_W;

  input clk;
  input rst_n;

  // partial words of the write windows
  input [PORTS-1:0] in_port_valid;
  output [PORTS-1:0] in_port_ready;
  input [PORTS*WORD_W-1:0] in_port_word;
  input [PORTS*BANK_W-1:0] in_port_bank;
  input [PORTS*DATA_W-1:0] in_port_data;
  input [PORTS*STRB_W-1:0] in_port_strb;
  input [PORTS*TAG_W-1:0] in_port_tag;

  // scrub write-back and stored injection
  input in_scrub_valid;
  output in_scrub_ready;
  input [WORD_W-1:0] in_scrub_word;
  input [BANK_W-1:0] in_scrub_bank;
  input in_inj_valid;
  output in_inj_ready;
  input [WORD_W-1:0] in_inj_word;
  input [BANK_W-1:0] in_inj_bank;
  input [STORED_W-1:0] in_inj_mask;

  // spare-row repair
  input in_rep_valid;
  output in_rep_ready;
  input [WORD_W-1:0] in_rep_word;
  input [BANK_W-1:0] in_rep_bank;
  input [TAG_SPARE_W-1:0] in_rep_spare;
  input [BANKS-1:0] bank_run;

  // lock broadcast and the waits on it
  output [HAZ_N-1:0] lock_valid;
  output [HAZ_N*WORD_W-1:0] lock_word;
  input [NREQ*HAZ_N-1:0] lock_wait;
  input [NREQ-1:0] xb_acc_valid;
  input [NREQ*BANK_W-1:0] xb_acc_bank;

  // crossbar requester
  output [BANKS-1:0] rmw_req;
  input [BANKS-1:0] rmw_gnt;
  output rmw_acc_valid;
  output [BANK_W-1:0] rmw_acc_bank;
  output rmw_acc_we;
  output [ROW_W-1:0] rmw_acc_row;
  output [STORED_W-1:0] rmw_acc_code;
  output [TAG_W-1:0] rmw_acc_tag;

  // rmw lane, full decoder output
  input rmw_ln_valid;
  input [2:0] rmw_ln_status;
  input [DATA_W-1:0] rmw_ln_data;
  input [STORED_W-1:0] rmw_ln_raw;
  /* verilator lint_off UNUSEDSIGNAL */
  // the tag carries the entry number in its low bits
  input [TAG_W-1:0] rmw_ln_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  input rmw_ln_fault;

  // completion of partial words
  output [PORTS-1:0] done_valid;
  output [PORTS*TAG_W-1:0] done_tag;
  output [PORTS-1:0] done_err;

  // retirement of a repair
  output rep_done_valid;
  output [RP_OUT_W-1:0] rep_done_outcome;
  output [BANKS-1:0] haz_bank_busy;

  integer                    h;
  integer                    j;
  integer                    s;
  integer                    r;
  integer                    k;
  integer                    n;

  // entry state
  reg     [  HAZ_N*ST_W-1:0] ent_st_q;
  reg     [HAZ_N*WORD_W-1:0] ent_word_q;
  reg     [HAZ_N*BANK_W-1:0] ent_bank_q;
  reg     [ HAZ_N*BANKS-1:0] ent_boh_q;
  reg     [HAZ_N*KIND_W-1:0] ent_kind_q;
  reg     [HAZ_N*PORT_W-1:0] ent_port_q;
  reg     [ HAZ_N*TAG_W-1:0] ent_tag_q;
  reg     [       HAZ_N-1:0] ent_err_q;
  // the entry's read was flagged by the decoder comparator once and is being read again
  reg     [       HAZ_N-1:0] ent_retry_q;
  reg     [ ENT_SPARE_W-1:0] ent_spare_q;
  reg     [   ENT_OUT_W-1:0] ent_out_q;
  reg     [  HAZ_N*NREQ-1:0] ent_wait_q;
  // bit i*HAZ_N+j: entry i was allocated before entry j
  reg     [ HAZ_N*HAZ_N-1:0] ent_older_q;
  // registered state decode for the intake
  reg     [       HAZ_N-1:0] ent_free_q;
  reg     [       HAZ_N-1:0] ent_hold_q;
  reg     [       HAZ_N-1:0] ent_rel_q;

  // decoded entry state
  reg     [       HAZ_N-1:0] ent_lock;
  reg     [       HAZ_N-1:0] ent_rel;
  reg     [       HAZ_N-1:0] ent_rdreq;
  reg     [       HAZ_N-1:0] ent_wrreq;
  reg     [       HAZ_N-1:0] ent_rep;
  reg     [       HAZ_N-1:0] ent_any_wait;
  reg     [       HAZ_N-1:0] ent_free;
  reg     [       HAZ_N-1:0] ent_held;
  reg     [  HAZ_N*NREQ-1:0] ent_wait_in;
  reg     [  HAZ_N*NREQ-1:0] ent_acc_at;
  reg     [  NREQ*BANKS-1:0] acc_boh;

  // intake
  wire    [        NSRC-1:0] src_valid;
  wire    [ NSRC*WORD_W-1:0] src_word;
  wire    [ NSRC*BANK_W-1:0] src_bank;
  reg     [  NSRC*BANKS-1:0] src_boh;
  reg     [        NSRC-1:0] src_ok;
  reg     [        NSRC-1:0] src_pick;
  reg     [        NSRC-1:0] src_above;
  reg     [        NSRC-1:0] src_rr_q;
  // bit a*NSRC+b: source a was marked before source b
  reg     [        NSRC-1:0] src_first_q;
  reg     [   NSRC*NSRC-1:0] src_older_q;
  wire    [        NSRC-1:0] src_first_ok;
  wire    [        NSRC-1:0] src_first_pick;
  wire    [        NSRC-1:0] src_rr_ok;
  wire    [        NSRC-1:0] src_rr_pick;
  wire    [        NSRC-1:0] src_low_pick;
  reg     [        NSRC-1:0] src_keep;
  reg     [        NSRC-1:0] src_mark;
  reg     [   NSRC*NSRC-1:0] src_older_d;
  reg     [       PORTS-1:0] port_ack_q;
  wire    [       HAZ_N-1:0] alloc_oh;
  reg     [       HAZ_W-1:0] alloc_idx;
  wire                       alloc_fire;
  reg     [      WORD_W-1:0] alloc_word;
  reg     [      BANK_W-1:0] alloc_bank;
  reg     [       BANKS-1:0] alloc_boh;
  reg     [      KIND_W-1:0] alloc_kind;
  reg     [      PORT_W-1:0] alloc_port;
  reg     [       TAG_W-1:0] alloc_tag;
  reg     [       PAY_W-1:0] alloc_pay;

  // entry data write, one cycle after allocation
  reg                        dwr_valid_q;
  reg     [       HAZ_W-1:0] dwr_idx_q;
  reg     [       PAY_W-1:0] dwr_pay_q;
  reg     [       PAR_N-1:0] dwr_par;

  // request pick for the next cycle: primary, and secondary in case the primary's grant arrives
  reg     [       HAZ_N-1:0] acc_oh;
  reg     [       HAZ_N-1:0] cand_wr;
  reg     [       HAZ_N-1:0] cand_rd;
  reg     [       HAZ_N-1:0] sec_cand_wr;
  reg     [       HAZ_N-1:0] sec_cand_rd;
  wire    [       HAZ_N-1:0] prim_wr_oh;
  wire    [       HAZ_N-1:0] prim_rd_oh;
  wire    [       HAZ_N-1:0] sec_wr_oh;
  wire    [       HAZ_N-1:0] sec_rd_oh;
  reg     [       HAZ_N-1:0] prim_oh;
  reg     [       HAZ_N-1:0] sec_oh;
  reg     [       HAZ_N-1:0] issue_oh;
  reg                        prim_valid_q;
  reg     [       HAZ_W-1:0] prim_idx_q;
  reg                        prim_we_q;
  reg     [      BANK_W-1:0] prim_bank_q;
  reg     [       BANKS-1:0] prim_boh_q;
  reg     [       ROW_W-1:0] prim_row_q;
  reg                        prim_rep_q;
  reg     [ TAG_SPARE_W-1:0] prim_spare_q;
  reg                        sec_valid_q;
  reg     [       HAZ_W-1:0] sec_idx_q;
  reg                        sec_we_q;
  reg     [      BANK_W-1:0] sec_bank_q;
  reg     [       BANKS-1:0] sec_boh_q;
  reg     [       ROW_W-1:0] sec_row_q;
  reg                        sec_rep_q;
  reg     [ TAG_SPARE_W-1:0] sec_spare_q;
  reg     [ ENT_SPARE_W-1:0] ent_wspare;
  reg     [ TAG_SPARE_W-1:0] prim_spare;
  reg     [ TAG_SPARE_W-1:0] sec_spare;

  // request issued this cycle, and the one issued last cycle whose grant may arrive now
  wire                       gnt_hit;
  wire                       issue_valid;
  wire    [       HAZ_W-1:0] issue_idx;
  wire                       issue_we;
  wire    [      BANK_W-1:0] issue_bank;
  wire    [       BANKS-1:0] issue_boh;
  wire    [       ROW_W-1:0] issue_row;
  wire                       issue_rep;
  wire    [ TAG_SPARE_W-1:0] issue_spare;
  reg     [       HAZ_W-1:0] last_idx_q;
  reg                        last_we_q;
  reg     [      BANK_W-1:0] last_bank_q;
  reg     [       BANKS-1:0] last_boh_q;
  reg     [       ROW_W-1:0] last_row_q;
  reg                        last_rep_q;
  reg     [ TAG_SPARE_W-1:0] last_spare_q;
  reg     [       TAG_W-1:0] acc_tag;
  wire    [    STORED_W-1:0] code_rd;
  wire    [  CODE_PAD_W-1:0] code_wr;
  /* verilator lint_off UNUSEDSIGNAL */
  // pad columns of the last tile are written as zero and never read
  wire    [  CODE_PAD_W-1:0] code_rd_pad;
  wire    [  DATA_PAD_W-1:0] data_rd;
  /* verilator lint_on UNUSEDSIGNAL */
  wire    [  DATA_PAD_W-1:0] data_wr;

  // lane outcome
  wire    [       HAZ_W-1:0] ln_idx;
  wire    [      KIND_W-1:0] ln_kind;
  wire                       ln_flag;
  wire                       ln_again;
  wire                       ln_give_up;
  wire                       ln_rep_fault;
  wire                       ln_good;
  wire                       ln_retire;
  wire                       ln_merge;
  wire    [    STORED_W-1:0] ln_word;
  wire    [    RP_OUT_W-1:0] ln_out;

  // merge stage
  reg                        s1_valid_q;
  reg     [       HAZ_W-1:0] s1_idx_q;
  reg     [      KIND_W-1:0] s1_kind_q;
  reg                        s1_good_q;
  reg     [    RP_OUT_W-1:0] s1_out_q;
  reg     [    STORED_W-1:0] s1_word_q;
  reg     [      WORD_W-1:0] s1_fold_q;
  wire    [        RF_W-1:0] s1_rf;
  reg     [       PAR_N-1:0] s1_par;
  wire                       s1_par_err;
  reg     [      DATA_W-1:0] s1_merged;
  wire    [    STORED_W-1:0] s1_next;
  wire                       s1_poison;

  // encode stage
  reg                        s2_valid_q;
  reg     [       HAZ_W-1:0] s2_idx_q;
  reg                        s2_inj_q;
  reg                        s2_poison_q;
  reg     [    RP_OUT_W-1:0] s2_out_q;
  reg     [    STORED_W-1:0] s2_word_q;
  reg     [      WORD_W-1:0] s2_fold_q;
  wire    [    STORED_W-1:0] s2_enc;
  wire    [    STORED_W-1:0] s2_code;

  // completion
  reg                        done_valid_q;
  reg     [      PORT_W-1:0] done_port_q;
  reg     [       TAG_W-1:0] done_tag_q;
  reg                        done_err_q;
  reg                        rep_done_valid_q;
  reg     [    RP_OUT_W-1:0] rep_done_outcome_q;

  // next entry state
  reg     [  HAZ_N*ST_W-1:0] st_d;
  reg     [  HAZ_N*NREQ-1:0] wait_d;
  reg     [       HAZ_N-1:0] release_now;
  reg     [       HAZ_N-1:0] alloc_now;
  reg     [  HAZ_N*ST_W-1:0] st_kept;
  reg     [       BANKS-1:0] busy;

  function [HAZ_W-1:0] sk_index;
    input [HAZ_N-1:0] vec;
    integer b;
    begin
      sk_index = {HAZ_W{1'b0}};
      for (b = 0; b < HAZ_N; b = b + 1) begin
        if (vec[b]) sk_index = sk_index | b[HAZ_W-1:0];
      end
    end
  endfunction

  // entry state decode
  always @* begin
    for (h = 0; h < HAZ_N; h = h + 1) begin
      ent_lock[h] = ent_st_q[h*ST_W+:ST_W] == ST_RREQ || ent_st_q[h*ST_W+:ST_W] == ST_RWAIT ||
          ent_st_q[h*ST_W+:ST_W] == ST_MERGE || ent_st_q[h*ST_W+:ST_W] == ST_WREQ;
      ent_rel[h] = ent_st_q[h*ST_W+:ST_W] == ST_REL;
      ent_rdreq[h] = ent_st_q[h*ST_W+:ST_W] == ST_RREQ;
      ent_wrreq[h] = ent_st_q[h*ST_W+:ST_W] == ST_WREQ;
      ent_rep[h] = ent_kind_q[h*KIND_W+:KIND_W] == KIND_REP;
    end
  end

  // waits on each entry's lock, and accepts of every requester at each entry's bank
  always @* begin
    for (r = 0; r < NREQ; r = r + 1) begin
      for (k = 0; k < BANKS; k = k + 1) begin
        acc_boh[r*BANKS+k] = xb_acc_valid[r] && xb_acc_bank[r*BANK_W+:BANK_W] == k[BANK_W-1:0];
      end
    end
    for (h = 0; h < HAZ_N; h = h + 1) begin
      for (r = 0; r < NREQ; r = r + 1) begin
        ent_wait_in[h*NREQ+r] = lock_wait[r*HAZ_N+h] & (r != REQ_RMW);
        ent_acc_at[h*NREQ+r]  = |(acc_boh[r*BANKS+:BANKS] & ent_boh_q[h*BANKS+:BANKS]);
      end
      ent_any_wait[h] = |ent_wait_in[h*NREQ+:NREQ];
    end
  end

  // a released entry with no waiter is free at once; one with waiters holds its word
  always @* begin
    for (h = 0; h < HAZ_N; h = h + 1) begin
      ent_free[h] = ent_free_q[h] || (ent_rel_q[h] && !ent_any_wait[h]);
      ent_held[h] = ent_hold_q[h] || (ent_rel_q[h] && ent_any_wait[h]);
    end
  end

  // intake: a source is allocated when its word is not held, its bank runs and a slot is free.
  // A port learns of its hand-off from the registered ready one cycle later and still offers
  // the same entry in that cycle, so its offer is ignored then.
  assign src_valid = {in_rep_valid, in_inj_valid, in_scrub_valid, in_port_valid & ~port_ack_q};
  assign src_word  = {in_rep_word, in_inj_word, in_scrub_word, in_port_word};

  // every source sends the bank of its word with it, so the hash is off the pick
  assign src_bank  = {in_rep_bank, in_inj_bank, in_scrub_bank, in_port_bank};

  always @* begin
    for (s = 0; s < NSRC; s = s + 1) begin
      for (k = 0; k < BANKS; k = k + 1) begin
        src_boh[s*BANKS+k] = src_bank[s*BANK_W+:BANK_W] == k[BANK_W-1:0];
      end
      src_ok[s] = src_valid[s] & bank_run[src_bank[s*BANK_W+:BANK_W]] & |ent_free;
      for (h = 0; h < HAZ_N; h = h + 1) begin
        if (ent_held[h] && ent_word_q[h*WORD_W+:WORD_W] == src_word[s*WORD_W+:WORD_W])
          src_ok[s] = 1'b0;
      end
    end
  end

  // Round-robin among the sources that can be allocated. The pointer also moves on allocations
  // made while a source's word is locked, so a port that relocks that word at every release could
  // win it each time. Sources passed over are therefore taken first, earliest marked first.
  assign src_first_ok = src_ok & src_first_q;

  sk_oldest #(
      .WIDTH(NSRC)
  ) u_src_oldest (
      .age_set   (src_first_ok),
      .age_older (src_older_q),
      .age_oldest(src_first_pick)
  );

  assign src_rr_ok = src_ok & src_rr_q;

  sk_lowest #(
      .WIDTH(NSRC)
  ) u_src_rr_lowest (
      .lowest_set (src_rr_ok),
      .lowest_pick(src_rr_pick)
  );

  sk_lowest #(
      .WIDTH(NSRC)
  ) u_src_lowest (
      .lowest_set (src_ok),
      .lowest_pick(src_low_pick)
  );

  always @* begin
    if (|src_first_ok) src_pick = src_first_pick;
    else if (|src_rr_ok) src_pick = src_rr_pick;
    else src_pick = src_low_pick;
    src_above[0] = 1'b0;
    for (s = 1; s < NSRC; s = s + 1) begin
      src_above[s] = src_above[s-1] | src_pick[s-1];
    end
  end

  assign alloc_fire = |src_ok;

  // marks: kept until picked; sources marked in one cycle are ordered by source number
  always @* begin
    src_keep = src_first_q & ~src_pick;
    src_mark = src_ok & ~src_pick & ~src_first_q;
    for (s = 0; s < NSRC; s = s + 1) begin
      for (n = 0; n < NSRC; n = n + 1) begin
        if (src_keep[s] && src_keep[n]) src_older_d[s*NSRC+n] = src_older_q[s*NSRC+n];
        else if (src_mark[s] && src_mark[n]) src_older_d[s*NSRC+n] = s < n;
        else src_older_d[s*NSRC+n] = src_keep[s] && src_mark[n];
      end
    end
  end

  sk_lowest #(
      .WIDTH(HAZ_N)
  ) u_alloc_lowest (
      .lowest_set (ent_free),
      .lowest_pick(alloc_oh)
  );

  always @* begin
    alloc_idx = sk_index(alloc_oh);
  end

  // allocated source's fields; the bank is decoded per source ahead of the late pick
  always @* begin
    alloc_word = {WORD_W{1'b0}};
    alloc_bank = {BANK_W{1'b0}};
    alloc_boh  = {BANKS{1'b0}};
    alloc_port = {PORT_W{1'b0}};
    alloc_tag  = {TAG_W{1'b0}};
    alloc_pay  = {PAY_W{1'b0}};
    for (s = 0; s < NSRC; s = s + 1) begin
      if (src_pick[s]) begin
        alloc_word = alloc_word | src_word[s*WORD_W+:WORD_W];
        alloc_bank = alloc_bank | src_bank[s*BANK_W+:BANK_W];
        alloc_boh  = alloc_boh | src_boh[s*BANKS+:BANKS];
      end
    end
    for (s = 0; s < PORTS; s = s + 1) begin
      if (src_pick[s]) begin
        alloc_port = alloc_port | s[PORT_W-1:0];
        alloc_tag = alloc_tag | in_port_tag[s*TAG_W+:TAG_W];
        alloc_pay[PART_W-1:0] = alloc_pay[PART_W-1:0] |
            {in_port_strb[s*STRB_W+:STRB_W], in_port_data[s*DATA_W+:DATA_W]};
      end
    end
    if (src_pick[SRC_INJ]) alloc_pay[STORED_W-1:0] = alloc_pay[STORED_W-1:0] | in_inj_mask;
    if (src_pick[SRC_SCRUB]) alloc_kind = KIND_SCRUB;
    else if (src_pick[SRC_INJ]) alloc_kind = KIND_INJ;
    else if (src_pick[SRC_REP]) alloc_kind = KIND_REP;
    else alloc_kind = KIND_PART;
  end

  assign in_port_ready  = port_ack_q;
  assign in_scrub_ready = src_pick[SRC_SCRUB];
  assign in_inj_ready   = src_pick[SRC_INJ];
  assign in_rep_ready   = src_pick[SRC_REP];

  // interleaved parity of the entry payload, bit i in group i mod 8
  always @* begin
    dwr_par = {PAR_N{1'b0}};
    for (k = 0; k < PAY_W; k = k + 1) begin
      dwr_par[k%PAR_N] = dwr_par[k%PAR_N] ^ dwr_pay_q[k];
    end
  end

  assign data_wr = {{(DATA_PAD_W - RF_W) {1'b0}}, dwr_par, dwr_pay_q};
  assign s1_rf   = data_rd[RF_W-1:0];

  genvar gt;
  generate
    for (gt = 0; gt < DATA_TILES; gt = gt + 1) begin : g_data_rf
      sk_rf_1r1w #(
          .DEPTH(HAZ_N),
          .WIDTH(DATA_TILE_W)
      ) u_rf (
          .clk       (clk),
          .rf_wr_en  (dwr_valid_q),
          .rf_wr_addr(dwr_idx_q),
          .rf_wr_data(data_wr[gt*DATA_TILE_W+:DATA_TILE_W]),
          .rf_rd_en  (ln_merge && ln_kind != KIND_SCRUB && ln_kind != KIND_REP),
          .rf_rd_addr(ln_idx),
          .rf_rd_data(data_rd[gt*DATA_TILE_W+:DATA_TILE_W])
      );
    end
  endgenerate

  // accept of the grant for last cycle's request
  assign gnt_hit       = |(rmw_gnt & last_boh_q);
  assign rmw_acc_valid = gnt_hit;
  assign rmw_acc_bank  = last_bank_q;
  assign rmw_acc_we    = last_we_q;
  assign rmw_acc_row   = last_row_q;
  assign rmw_acc_code  = code_rd & {STORED_W{last_we_q}};
  assign rmw_acc_tag   = acc_tag;

  // tag of the accepted access, all from registers
  always @* begin
    acc_tag = {TAG_W{1'b0}};
    acc_tag[HAZ_W-1:0] = last_idx_q;
    acc_tag[TAG_REPAIR] = last_rep_q;
    acc_tag[TAG_SPARE+:TAG_SPARE_W] = last_spare_q;
  end

  always @* begin
    acc_oh = {HAZ_N{1'b0}};
    acc_oh[last_idx_q] = gnt_hit;
  end

  // request this cycle; the entry just granted is left out
  assign issue_valid = gnt_hit ? sec_valid_q : prim_valid_q;
  assign issue_idx   = gnt_hit ? sec_idx_q : prim_idx_q;
  assign issue_we    = gnt_hit ? sec_we_q : prim_we_q;
  assign issue_bank  = gnt_hit ? sec_bank_q : prim_bank_q;
  assign issue_boh   = gnt_hit ? sec_boh_q : prim_boh_q;
  assign issue_row   = gnt_hit ? sec_row_q : prim_row_q;
  assign issue_rep   = gnt_hit ? sec_rep_q : prim_rep_q;
  assign issue_spare = gnt_hit ? sec_spare_q : prim_spare_q;
  assign rmw_req     = issue_boh & {BANKS{issue_valid}};

  always @* begin
    issue_oh = {HAZ_N{1'b0}};
    issue_oh[issue_idx] = issue_valid;
  end

  // The spare goes out with a repair's install write only. It is masked from the entry state
  // ahead of the late pick, and the one-hot pick selects it by AND-OR.
  always @* begin
    prim_spare = {TAG_SPARE_W{1'b0}};
    sec_spare  = {TAG_SPARE_W{1'b0}};
    for (h = 0; h < HAZ_N; h = h + 1) begin
      ent_wspare[h*TAG_SPARE_W+:TAG_SPARE_W] = ent_spare_q[h*TAG_SPARE_W+:TAG_SPARE_W] &
          {TAG_SPARE_W{ent_rep[h] & ent_wrreq[h]}};
      prim_spare = prim_spare |
          (ent_wspare[h*TAG_SPARE_W+:TAG_SPARE_W] & {TAG_SPARE_W{prim_oh[h]}});
      sec_spare = sec_spare | (ent_wspare[h*TAG_SPARE_W+:TAG_SPARE_W] & {TAG_SPARE_W{sec_oh[h]}});
    end
  end

  // next cycle's pick: oldest write, else oldest read
  always @* begin
    cand_wr = ent_wrreq & ~acc_oh;
    cand_rd = ent_rdreq & ~acc_oh;
    sec_cand_wr = cand_wr & ~issue_oh;
    sec_cand_rd = cand_rd & ~issue_oh;
  end

  // Writes and reads are picked apart and chosen after, so the choice does not add to the depth
  // of the age pick.
  sk_oldest #(
      .WIDTH(HAZ_N)
  ) u_prim_wr_oldest (
      .age_set   (cand_wr),
      .age_older (ent_older_q),
      .age_oldest(prim_wr_oh)
  );

  sk_oldest #(
      .WIDTH(HAZ_N)
  ) u_prim_rd_oldest (
      .age_set   (cand_rd),
      .age_older (ent_older_q),
      .age_oldest(prim_rd_oh)
  );

  sk_oldest #(
      .WIDTH(HAZ_N)
  ) u_sec_wr_oldest (
      .age_set   (sec_cand_wr),
      .age_older (ent_older_q),
      .age_oldest(sec_wr_oh)
  );

  sk_oldest #(
      .WIDTH(HAZ_N)
  ) u_sec_rd_oldest (
      .age_set   (sec_cand_rd),
      .age_older (ent_older_q),
      .age_oldest(sec_rd_oh)
  );

  always @* begin
    if (|cand_wr) prim_oh = prim_wr_oh;
    else prim_oh = prim_rd_oh;
    if (|sec_cand_wr) sec_oh = sec_wr_oh;
    else sec_oh = sec_rd_oh;
  end

  // codeword of the entry requested for its write, read in the request cycle
  assign code_wr = {{(CODE_PAD_W - STORED_W) {1'b0}}, s2_code};
  assign code_rd = code_rd_pad[STORED_W-1:0];

  generate
    for (gt = 0; gt < CODE_TILES; gt = gt + 1) begin : g_code_rf
      sk_rf_1r1w #(
          .DEPTH(HAZ_N),
          .WIDTH(CODE_TILE_W)
      ) u_rf (
          .clk       (clk),
          .rf_wr_en  (s2_valid_q),
          .rf_wr_addr(s2_idx_q),
          .rf_wr_data(code_wr[gt*CODE_TILE_W+:CODE_TILE_W]),
          .rf_rd_en  (issue_valid & issue_we),
          .rf_rd_addr(issue_idx),
          .rf_rd_data(code_rd_pad[gt*CODE_TILE_W+:CODE_TILE_W])
      );
    end
  endgenerate

  // lane outcome: clean and poison scrub words retire, every other word is merged
  assign ln_idx = rmw_ln_tag[HAZ_W-1:0];
  assign ln_kind = ent_kind_q[ln_idx*KIND_W+:KIND_W];

  // A read flagged by the decoder comparator is read once more under the same lock. A second
  // flag retires a scrub or repair entry with no write, and a partial word writes poison. A
  // stored fault is applied to the raw word whatever the decoders say, so it ignores the flag.
  assign ln_flag = rmw_ln_valid && rmw_ln_fault && ln_kind != KIND_INJ;
  assign ln_again = ln_flag && !ent_retry_q[ln_idx];
  assign ln_give_up = ln_flag && ent_retry_q[ln_idx] && ln_kind != KIND_PART;
  assign ln_rep_fault = ln_give_up && ln_kind == KIND_REP;

  assign ln_good = !ln_flag && (rmw_ln_status == DEC_CLEAN || rmw_ln_status == DEC_CORR);
  assign ln_retire = ln_give_up || (rmw_ln_valid && !ln_flag && ln_kind == KIND_SCRUB &&
      (rmw_ln_status == DEC_CLEAN || rmw_ln_status == DEC_POISON));
  assign ln_merge = rmw_ln_valid & ~ln_retire & ~ln_again;
  assign ln_out = (rmw_ln_status == DEC_CLEAN) ? RP_OUT_CLEAN :
      (rmw_ln_status == DEC_CORR) ? RP_OUT_CORR : RP_OUT_POISON;

  // merge base: corrected data when readable, raw data otherwise; injection keeps the raw word.
  // A repair's clean word is re-encoded from the lane data, which equals the raw data.
  assign ln_word = (ln_kind == KIND_INJ || !ln_good) ? rmw_ln_raw :
      {rmw_ln_raw[STORED_W-1:DATA_W], rmw_ln_data};

  // merge stage: parity check, byte merge, injection flips
  always @* begin
    s1_par = {PAR_N{1'b0}};
    for (k = 0; k < PAY_W; k = k + 1) begin
      s1_par[k%PAR_N] = s1_par[k%PAR_N] ^ s1_rf[k];
    end
    for (k = 0; k < STRB_W; k = k + 1) begin
      s1_merged[k*8+:8] = s1_rf[DATA_W+k] ? s1_rf[k*8+:8] : s1_word_q[k*8+:8];
    end
  end

  assign s1_par_err = |(s1_par ^ s1_rf[PAY_W+:PAR_N]);

  assign s1_next = (s1_kind_q == KIND_INJ) ? s1_word_q ^ s1_rf[STORED_W-1:0] :
      (s1_kind_q == KIND_PART) ? {s1_word_q[STORED_W-1:DATA_W], s1_merged} : s1_word_q;

  assign s1_poison = (s1_kind_q == KIND_PART) ? ~s1_good_q | s1_par_err :
      (s1_kind_q == KIND_SCRUB || s1_kind_q == KIND_REP) & ~s1_good_q;

  // encode stage
  sk_bch_enc #(
      .GF_M  (GF_M),
      .ECC_T (ECC_T),
      .DATA_W(DATA_W),
      .FOLD_W(FOLD_W)
  ) u_enc (
      .enc_data  (s2_word_q[DATA_W-1:0]),
      .enc_fold  (s2_fold_q),
      .enc_poison(s2_poison_q),
      .enc_code  (s2_enc)
  );

  assign s2_code = s2_inj_q ? s2_word_q : s2_enc;

  // entry state transitions
  always @* begin
    st_d = ent_st_q;
    wait_d = ent_wait_q;
    release_now = {HAZ_N{1'b0}};
    for (h = 0; h < HAZ_N; h = h + 1) begin
      case (ent_st_q[h*ST_W+:ST_W])
        ST_RREQ:  if (acc_oh[h]) st_d[h*ST_W+:ST_W] = ST_RWAIT;
        ST_RWAIT:
        if (rmw_ln_valid && ln_idx == h[HAZ_W-1:0]) begin
          if (ln_retire) release_now[h] = 1'b1;
          else if (ln_again) st_d[h*ST_W+:ST_W] = ST_RREQ;
          else st_d[h*ST_W+:ST_W] = ST_MERGE;
        end
        ST_MERGE: if (s2_valid_q && s2_idx_q == h[HAZ_W-1:0]) st_d[h*ST_W+:ST_W] = ST_WREQ;
        ST_WREQ:  if (acc_oh[h]) release_now[h] = 1'b1;
        ST_REL, ST_BAR: begin
          // waiters are sampled in the first cycle after the lock, then cleared by accepts
          if (ent_rel[h]) wait_d[h*NREQ+:NREQ] = ent_wait_in[h*NREQ+:NREQ];
          wait_d[h*NREQ+:NREQ] = wait_d[h*NREQ+:NREQ] & ~ent_acc_at[h*NREQ+:NREQ];
          st_d[h*ST_W+:ST_W]   = (|wait_d[h*NREQ+:NREQ]) ? ST_BAR : ST_FREE;
        end
        default:  ;
      endcase
      if (release_now[h]) st_d[h*ST_W+:ST_W] = ST_REL;
      st_kept[h*ST_W+:ST_W] = st_d[h*ST_W+:ST_W];
      alloc_now[h] = alloc_fire && alloc_oh[h];
      if (alloc_now[h]) st_d[h*ST_W+:ST_W] = ST_RREQ;
    end
  end

  // entry registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ent_st_q    <= {HAZ_N * ST_W{1'b0}};
      ent_word_q  <= {HAZ_N * WORD_W{1'b0}};
      ent_bank_q  <= {HAZ_N * BANK_W{1'b0}};
      ent_boh_q   <= {HAZ_N * BANKS{1'b0}};
      ent_kind_q  <= {HAZ_N * KIND_W{1'b0}};
      ent_port_q  <= {HAZ_N * PORT_W{1'b0}};
      ent_err_q   <= {HAZ_N{1'b0}};
      ent_retry_q <= {HAZ_N{1'b0}};
      ent_spare_q <= {ENT_SPARE_W{1'b0}};
      ent_out_q   <= {ENT_OUT_W{1'b0}};
      ent_wait_q  <= {HAZ_N * NREQ{1'b0}};
      ent_older_q <= {HAZ_N * HAZ_N{1'b0}};
      ent_free_q  <= {HAZ_N{1'b1}};
      ent_hold_q  <= {HAZ_N{1'b0}};
      ent_rel_q   <= {HAZ_N{1'b0}};
      src_rr_q    <= {NSRC{1'b0}};
      src_first_q <= {NSRC{1'b0}};
      src_older_q <= {NSRC * NSRC{1'b0}};
      port_ack_q  <= {PORTS{1'b0}};
    end else begin
      ent_st_q   <= st_d;
      port_ack_q <= src_pick[PORTS-1:0];
      // the late allocation only overrides the decode of the kept state
      for (h = 0; h < HAZ_N; h = h + 1) begin
        ent_free_q[h] <= !alloc_now[h] && st_kept[h*ST_W+:ST_W] == ST_FREE;
        ent_hold_q[h] <= alloc_now[h] ||
            (st_kept[h*ST_W+:ST_W] != ST_FREE && st_kept[h*ST_W+:ST_W] != ST_REL);
        ent_rel_q[h] <= !alloc_now[h] && st_kept[h*ST_W+:ST_W] == ST_REL;
      end
      ent_wait_q <= wait_d;
      if (alloc_fire) begin
        src_rr_q <= src_above;
      end
      src_first_q <= src_keep | src_mark;
      src_older_q <= src_older_d;
      // The first free entry takes the intake's fields in every cycle, allocated or not, so the
      // late allocation decides only entry states. A free entry's fields are never read.
      for (h = 0; h < HAZ_N; h = h + 1) begin
        if (alloc_oh[h]) begin
          ent_word_q[h*WORD_W+:WORD_W] <= alloc_word;
          ent_bank_q[h*BANK_W+:BANK_W] <= alloc_bank;
          ent_boh_q[h*BANKS+:BANKS]    <= alloc_boh;
          ent_kind_q[h*KIND_W+:KIND_W] <= alloc_kind;
          ent_port_q[h*PORT_W+:PORT_W] <= alloc_port;
          ent_spare_q[h*TAG_SPARE_W+:TAG_SPARE_W] <= in_rep_spare;
        end
      end
      // the new entry is the youngest; without an allocation only a free entry's order changes
      for (h = 0; h < HAZ_N; h = h + 1) begin
        for (j = 0; j < HAZ_N; j = j + 1) begin
          if (alloc_oh[j]) ent_older_q[h*HAZ_N+j] <= (h != j);
          else if (alloc_oh[h]) ent_older_q[h*HAZ_N+j] <= 1'b0;
        end
      end
      // the entry keeps its age through the second read; a new entry starts unflagged
      for (h = 0; h < HAZ_N; h = h + 1) begin
        if (alloc_oh[h]) ent_retry_q[h] <= 1'b0;
      end
      if (ln_again) ent_retry_q[ln_idx] <= 1'b1;
      if (s2_valid_q) begin
        ent_err_q[s2_idx_q] <= s2_poison_q;
        ent_out_q[s2_idx_q*RP_OUT_W+:RP_OUT_W] <= s2_out_q;
      end
    end
  end

  // entry tag, no reset
  always @(posedge clk) begin
    for (h = 0; h < HAZ_N; h = h + 1) begin
      if (alloc_oh[h]) ent_tag_q[h*TAG_W+:TAG_W] <= alloc_tag;
    end
  end

  // request pipeline
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prim_valid_q <= 1'b0;
      prim_idx_q   <= {HAZ_W{1'b0}};
      prim_we_q    <= 1'b0;
      prim_bank_q  <= {BANK_W{1'b0}};
      prim_boh_q   <= {BANKS{1'b0}};
      prim_row_q   <= {ROW_W{1'b0}};
      prim_rep_q   <= 1'b0;
      prim_spare_q <= {TAG_SPARE_W{1'b0}};
      sec_valid_q  <= 1'b0;
      sec_idx_q    <= {HAZ_W{1'b0}};
      sec_we_q     <= 1'b0;
      sec_bank_q   <= {BANK_W{1'b0}};
      sec_boh_q    <= {BANKS{1'b0}};
      sec_row_q    <= {ROW_W{1'b0}};
      sec_rep_q    <= 1'b0;
      sec_spare_q  <= {TAG_SPARE_W{1'b0}};
      last_idx_q   <= {HAZ_W{1'b0}};
      last_we_q    <= 1'b0;
      last_bank_q  <= {BANK_W{1'b0}};
      last_boh_q   <= {BANKS{1'b0}};
      last_row_q   <= {ROW_W{1'b0}};
      last_rep_q   <= 1'b0;
      last_spare_q <= {TAG_SPARE_W{1'b0}};
    end else begin
      prim_valid_q <= |prim_oh;
      prim_idx_q   <= sk_index(prim_oh);
      prim_we_q    <= |(prim_oh & ent_wrreq);
      sec_valid_q  <= |sec_oh;
      sec_idx_q    <= sk_index(sec_oh);
      sec_we_q     <= |(sec_oh & ent_wrreq);
      prim_rep_q   <= |(prim_oh & ent_rep);
      sec_rep_q    <= |(sec_oh & ent_rep);
      prim_bank_q  <= {BANK_W{1'b0}};
      prim_boh_q   <= {BANKS{1'b0}};
      prim_row_q   <= {ROW_W{1'b0}};
      sec_bank_q   <= {BANK_W{1'b0}};
      sec_boh_q    <= {BANKS{1'b0}};
      sec_row_q    <= {ROW_W{1'b0}};
      prim_spare_q <= prim_spare;
      sec_spare_q  <= sec_spare;
      for (h = 0; h < HAZ_N; h = h + 1) begin
        if (prim_oh[h]) begin
          prim_bank_q <= ent_bank_q[h*BANK_W+:BANK_W];
          prim_boh_q  <= ent_boh_q[h*BANKS+:BANKS];
          prim_row_q  <= sk_row_of(ent_word_q[h*WORD_W+:WORD_W]);
        end
        if (sec_oh[h]) begin
          sec_bank_q <= ent_bank_q[h*BANK_W+:BANK_W];
          sec_boh_q  <= ent_boh_q[h*BANKS+:BANKS];
          sec_row_q  <= sk_row_of(ent_word_q[h*WORD_W+:WORD_W]);
        end
      end
      last_idx_q   <= issue_idx;
      last_we_q    <= issue_we;
      last_bank_q  <= issue_bank;
      last_boh_q   <= issue_boh & {BANKS{issue_valid}};
      last_row_q   <= issue_row;
      last_rep_q   <= issue_rep;
      last_spare_q <= issue_spare;
    end
  end

  // merge and encode pipeline control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dwr_valid_q <= 1'b0;
      dwr_idx_q   <= {HAZ_W{1'b0}};
      s1_valid_q  <= 1'b0;
      s1_idx_q    <= {HAZ_W{1'b0}};
      s1_kind_q   <= KIND_PART;
      s1_good_q   <= 1'b0;
      s1_out_q    <= RP_OUT_CLEAN;
      s2_valid_q  <= 1'b0;
      s2_idx_q    <= {HAZ_W{1'b0}};
      s2_inj_q    <= 1'b0;
      s2_poison_q <= 1'b0;
      s2_out_q    <= RP_OUT_CLEAN;
    end else begin
      dwr_valid_q <= alloc_fire & ~src_pick[SRC_SCRUB] & ~src_pick[SRC_REP];
      dwr_idx_q   <= alloc_idx;
      s1_valid_q  <= ln_merge;
      s1_idx_q    <= ln_idx;
      s1_kind_q   <= ln_kind;
      s1_good_q   <= ln_good;
      s1_out_q    <= ln_out;
      s2_valid_q  <= s1_valid_q;
      s2_idx_q    <= s1_idx_q;
      s2_inj_q    <= s1_kind_q == KIND_INJ;
      s2_poison_q <= s1_poison;
      s2_out_q    <= s1_out_q;
    end
  end

  // pipeline payload, no reset
  always @(posedge clk) begin
    dwr_pay_q <= alloc_pay;
    s1_word_q <= ln_word;
    s1_fold_q <= sk_fold_of(ent_word_q[ln_idx*WORD_W+:WORD_W]);
    s2_word_q <= s1_next;
    s2_fold_q <= s1_fold_q;
  end

  // completion of a partial word, the cycle after its write is accepted
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_port_q  <= {PORT_W{1'b0}};
      done_tag_q   <= {TAG_W{1'b0}};
      done_err_q   <= 1'b0;
    end else begin
      done_valid_q <= gnt_hit && last_we_q && ent_kind_q[last_idx_q*KIND_W+:KIND_W] == KIND_PART;
      done_port_q  <= ent_port_q[last_idx_q*PORT_W+:PORT_W];
      done_tag_q   <= ent_tag_q[last_idx_q*TAG_W+:TAG_W];
      done_err_q   <= ent_err_q[last_idx_q];
    end
  end

  // Retirement of a repair, the cycle after its write is accepted or after its second flagged
  // read. Repairs are handed off one at a time, so the two never meet.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rep_done_valid_q   <= 1'b0;
      rep_done_outcome_q <= RP_OUT_CLEAN;
    end else begin
      rep_done_valid_q   <= (gnt_hit && last_we_q && last_rep_q) || ln_rep_fault;
      rep_done_outcome_q <= ln_rep_fault ? RP_OUT_FAULT : ent_out_q[last_idx_q*RP_OUT_W+:RP_OUT_W];
    end
  end

  assign rep_done_valid   = rep_done_valid_q;
  assign rep_done_outcome = rep_done_outcome_q;

  genvar gp;
  generate
    for (gp = 0; gp < PORTS; gp = gp + 1) begin : g_done
      localparam [PORT_W-1:0] PORT_NUM = gp;
      assign done_valid[gp] = done_valid_q && done_port_q == PORT_NUM;
      assign done_tag[gp*TAG_W+:TAG_W] = done_tag_q;
      assign done_err[gp] = done_err_q;
    end
  endgenerate

  // lock broadcast and busy banks
  always @* begin
    busy = {BANKS{1'b0}};
    for (h = 0; h < HAZ_N; h = h + 1) begin
      if (ent_st_q[h*ST_W+:ST_W] != ST_FREE) busy = busy | ent_boh_q[h*BANKS+:BANKS];
    end
  end

  assign lock_valid    = ent_lock;
  assign lock_word     = ent_word_q;
  assign haz_bank_busy = busy;

endmodule
