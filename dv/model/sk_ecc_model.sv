`include "sk_tb_defs.svh"
module sk_ecc_model #(
    parameter int DATA_W = 256,
    parameter int ECC_T  = 2,
    parameter int GF_M   = 9,
    parameter int BANKS  = 16,
    parameter int ROWS   = 8192,
    parameter int PORTS  = 4,
    parameter int ID_W   = 6,
    parameter int ADDR_W = 32,
    parameter int SPARE_ROWS = 4
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [              63:0] cycle,
    input logic [         PORTS-1:0] awvalid,
    input logic [         PORTS-1:0] awready,
    input logic [    PORTS*ID_W-1:0] awid,
    input logic [  PORTS*ADDR_W-1:0] awaddr,
    input logic [       PORTS*8-1:0] awlen,
    input logic [       PORTS*3-1:0] awsize,
    input logic [       PORTS*2-1:0] awburst,
    input logic [         PORTS-1:0] wvalid,
    input logic [         PORTS-1:0] wready,
    input logic [  PORTS*DATA_W-1:0] wdata,
    input logic [PORTS*DATA_W/8-1:0] wstrb,
    input logic [         PORTS-1:0] wlast,
    input logic [         PORTS-1:0] bvalid,
    input logic [         PORTS-1:0] bready,
    input logic [    PORTS*ID_W-1:0] bid,
    input logic [       PORTS*2-1:0] bresp,
    input logic [         PORTS-1:0] arvalid,
    input logic [         PORTS-1:0] arready,
    input logic [    PORTS*ID_W-1:0] arid,
    input logic [  PORTS*ADDR_W-1:0] araddr,
    input logic [       PORTS*8-1:0] arlen,
    input logic [       PORTS*3-1:0] arsize,
    input logic [       PORTS*2-1:0] arburst,
    input logic [         PORTS-1:0] rvalid,
    input logic [         PORTS-1:0] rready,
    input logic [    PORTS*ID_W-1:0] rid,
    input logic [  PORTS*DATA_W-1:0] rdata,
    input logic [       PORTS*2-1:0] rresp,
    input logic [         PORTS-1:0] rlast,
    input logic [         PORTS-1:0] rpoison,
    input logic                      psel,
    input logic                      penable,
    input logic                      pwrite,
    input logic [              11:0] paddr,
    input logic [              31:0] pwdata,
    input logic [               3:0] pstrb,
    input logic [               2:0] pprot,
    input logic [              31:0] prdata,
    input logic                      pready,
    input logic                      pslverr,
    input logic                      alarm_ce,
    input logic                      alarm_ue,
    input logic                      alarm_hard,
    input logic                      alarm_cfg,
    input logic                      alarm_dec,
    input logic                      irq,
    input logic                      inj_strap  // injection hook
);

  // geometry from the specification
  localparam int STRB_W = DATA_W / 8;

  localparam int OFF_W = $clog2(STRB_W);
  localparam int BANK_W = $clog2(BANKS);
  localparam int ROW_W = $clog2(ROWS);
  localparam int WORD_W = ROW_W + BANK_W;
  localparam int M_FOLD_W = WORD_W;
  localparam int M_STORED_W = DATA_W + GF_M * ECC_T + 1;
  localparam longint CUBE_BYTES = longint'(BANKS) * ROWS * STRB_W;
  localparam int NWORDS = BANKS * ROWS;
  localparam int NREQ = 2 * PORTS + 2;

  // outcomes and their mask bits
  localparam int OC_CLEAN = 0;

  localparam int OC_CORR = 1;
  localparam int OC_UE = 2;
  localparam int OC_ADDR = 3;
  localparam int OC_POISON = 4;
  localparam logic [4:0] OM_ANY = 5'b11111;
  localparam logic [4:0] OM_BAD = 5'b11100;
  localparam logic [1:0] R_OKAY = 2'b00;
  localparam logic [1:0] R_SLVERR = 2'b10;
  localparam logic [1:0] R_DECERR = 2'b11;

  // patrol: on since reset, words it may visit, events not yet accounted
  bit           scrub_ever;

  bit           scrub_live;
  bit           scrub_unsettled;
  bit           late_known;
  logic  [31:0] passes_last;
  logic  [31:0] passes_read;

  `include "sk_axi_beats.svh"

  `include "sk_gf.svh"

  `ifdef SK_HAVE_TABLES
  `include "sk_bch_tables.vh"
  `endif

  // generated tables
  bit tables_warned = 0;

  // ---------------------------------------------------------------------------------------------
  // word states: every value a read may see, by how many writes of each stream are applied
  typedef struct packed {
    logic [3:0][31:0]      pre;
    logic                  poison;
    logic [M_STORED_W-1:0] flips;
    logic [M_FOLD_W-1:0]   fsrc;
    logic [DATA_W-1:0]     val;
    logic                  inj;  // injection hook: stored fault applied
    // repair hook: the fields above are the word as reads see it, through a spare when its row
    // is remapped, and the m fields then hold the macro row
    logic                  xdec;  // another row's spare content, decoded exactly
    logic                  mpoison;
    logic [M_STORED_W-1:0] mflips;
    logic [M_FOLD_W-1:0]   mfsrc;
    logic [DATA_W-1:0]     mval;
  } st_t;

  typedef struct packed {
    longint                word;
    int                    port;
    int                    bseq;
    logic [DATA_W-1:0]     data;
    logic [STRB_W-1:0]     mask;
    logic                  partial;
    logic                  saw_ok;
    logic                  saw_bad;
    logic                  ev_set;
    logic                  ev_multi;
    logic                  ev_poison;
    logic                  voided;
    logic                  mvoided;  // an address fault sent the macro copy of a remapped row away
    logic                  ev_xdec;
    logic [M_STORED_W-1:0] ev_flips;
    logic [M_FOLD_W-1:0]   ev_fsrc;
    logic                  ev_dirty;  // some state it may meet is not clean
    logic                  ev_early;  // its event was taken at the engine's decode
    logic                  dec_poison;  // both its reads flagged by the decoder comparison
  } wr_t;

  longint trace_word;
  st_t    sts               [longint] [$];
  int     pw                [longint] [$];
  longint pbase             [longint];
  longint nwr               [longint];
  wr_t    wrs               [int];
  bit     wr_held           [int];
  int     wr_next;
  bit     dirty             [longint];
  int     max_states = 4096;

  // Each port's writes in b order. A word's states can be pruned only once the floor of a port
  // passes one of its writes, so pruning visits just those words. Anything else that removes
  // states or marks a word dirty sets gc_sweep, and the next pruning visits every dirty word.
  typedef struct packed {
    longint bseq;
    longint word;
  } pend_t;
  pend_t  pend_q            [4][$];
  bit     gc_sweep;

  // per-port counts of accepted b responses, and the floor still seen by reads in flight
  longint bcount[4];

  typedef struct {
    int     id;
    longint addr;
    int     len;
    int     size;
    int     burst;
    bit     illegal;
    bit     decerr;
    longint bsnap[4];
    int     beat;
    longint acc_cycle;
  } rd_t;

  rd_t rd_q[4][$];

  // ---------------------------------------------------------------------------------------------
  // error events, counters, captures and alarms
  typedef struct packed {
    int                  bank;
    logic [M_FOLD_W-1:0] fold;
    logic [M_SYN_W-1:0]  syn;
    logic [4:0]          om;
    int                  source;
  } ev_t;

  int           ce_count        [32];
  int           ue_count;
  int           addr_count;
  int           poison_count;
  int           amb_count;
  // events of either outcome that one of the two counts may hold alone, after the other's clear
  int           amb_ue;
  int           amb_addr;
  bit           first_valid;
  ev_t          first_ev;
  bit           last_valid;
  ev_t          last_ev;
  logic  [ 7:0] status;
  bit           uncertain;
  string        uncertain_why;
  int           events;

  // registers
  logic         cfg_lock;

  logic  [31:0] r_wrr0;
  logic  [31:0] r_wrr1;
  logic  [15:0] r_ce_thresh;
  logic  [23:0] r_scrub_period;
  logic  [15:0] r_scrub_backlog;
  logic  [31:0] r_exit_mode;
  logic  [15:0] r_irq_spacing;
  logic  [ 8:0] r_irq_enable;
  logic         r_scrub_enable;
  logic         r_repair_auto;
  logic  [31:0] bank_run_expect;
  bit           bank_run_known;
  logic  [31:0] bank_ret_expect;
  bit           bank_ret_known;
  logic  [31:0] bank_pass_expect;
  bit           bank_pass_known;
  int           apb_checks;
  int           beats_checked;
  int           b_checked;

  // ---------------------------------------------------------------------------------------------
  // write bursts
  typedef struct {
    int                id;
    longint            addr;
    int                len;
    int                size;
    int                burst;
    bit                illegal;
    bit                decerr;
    int                bseq;
    int                beat;
    bit                draining;
    bit                framing;
    bit                wdone;
    longint            gword;
    logic [DATA_W-1:0] gdata;
    logic [STRB_W-1:0] gmask;
    bit                gopen;
    longint            acc_cycle;
  } wb_t;

  wb_t wb_q[4][$];
  int bwids[longint][$];
  int w_ptr[4];
  int aw_seq[4];
  longint r_present[4];
  longint b_present[4];
  logic [PORTS-1:0] rv_q;
  logic [PORTS-1:0] rh_q;
  logic [PORTS-1:0] bv_q;
  logic [PORTS-1:0] bh_q;

  initial begin
    gf_init();
    self_check();
    reset_all();
    bank_run_expect = '0;
    apb_checks = 0;
    if (!$value$plusargs("TRACE_WORD=%h", trace_word)) trace_word = -1;
    beats_checked = 0;
    b_checked = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_all();
      rv_q <= '0;
      rh_q <= '0;
      bv_q <= '0;
      bh_q <= '0;
    end else if (tb.armed) begin
      // presentation cycles of r and b beats
      for (int p = 0; p < PORTS; p++) begin
        if (rvalid[p] && (!rv_q[p] || rh_q[p])) r_present[p] = cycle;
        if (bvalid[p] && (!bv_q[p] || bh_q[p])) b_present[p] = cycle;
      end
      inj_bank_cycle();  // injection hook: this cycle's bank accesses
      df_step();  // decoder hook: accesses at their lane inputs
      rv_q <= rvalid;
      rh_q <= rvalid & rready;
      bv_q <= bvalid;
      bh_q <= bvalid & bready;

      // ar before b, so a read takes the b count of earlier cycles
      for (int p = 0; p < PORTS; p++) begin
        if (arvalid[p] && arready[p]) begin
          rd_t x;
          x.id    = arid[p*ID_W+:ID_W];
          x.addr  = araddr[p*ADDR_W+:ADDR_W];
          x.len   = arlen[p*8+:8];
          x.size  = arsize[p*3+:3];
          x.burst = arburst[p*2+:2];
          x.decerr  = !in_cube(x.addr);
          x.illegal = axb_illegal(x.addr, x.len, x.size, x.burst);
          for (int q = 0; q < 4; q++) x.bsnap[q] = bcount[q];
          x.beat = 0;
          x.acc_cycle = cycle;
          rd_q[p].push_back(x);
          inj_port_read(p, x);  // injection hook
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (awvalid[p] && awready[p]) begin
          wb_t x;
          x.id    = awid[p*ID_W+:ID_W];
          x.addr  = awaddr[p*ADDR_W+:ADDR_W];
          x.len   = awlen[p*8+:8];
          x.size  = awsize[p*3+:3];
          x.burst = awburst[p*2+:2];
          x.decerr  = !in_cube(x.addr);
          x.illegal = axb_illegal(x.addr, x.len, x.size, x.burst);
          x.bseq  = aw_seq[p]++;
          x.beat  = 0;
          x.draining = 0;
          x.framing = 0;
          x.wdone = 0;
          x.gopen = 0;
          x.gmask = '0;
          x.gdata = '0;
          x.gword = 0;
          x.acc_cycle = cycle;
          wb_q[p].push_back(x);
        end
      end
      for (int p = 0; p < PORTS; p++) begin
        if (wvalid[p] && wready[p])
          w_beat(p, wdata[p*DATA_W+:DATA_W], wstrb[p*STRB_W+:STRB_W], wlast[p]);
      end
      for (int p = 0; p < PORTS; p++) begin
        if (bvalid[p] && bready[p]) b_resp(p, bid[p*ID_W+:ID_W], bresp[p*2+:2]);
      end
      for (int p = 0; p < PORTS; p++) begin
        if (rvalid[p] && rready[p])
          r_beat(p, rid[p*ID_W+:ID_W], rdata[p*DATA_W+:DATA_W], rresp[p*2+:2], rlast[p],
                 rpoison[p]);
      end
      if ((bvalid & bready) != 0 || (rvalid & rready & rlast) != 0) gc_all();

      if (psel && penable && pready) apb_xfer();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // injection unit and its registers
  `include "sk_model_inject.svh"

  // spare-row repair
  `include "sk_model_repair.svh"

  // the patrol placed at its accesses
  `include "sk_model_patrol.svh"

  // duplicated decoder
  `include "sk_model_dec.svh"

  // chirp window
  `include "sk_model_chirp.svh"

  class sk_model_core;

    // ---------------------------------------------------------------------------------------------
    // address map
    function automatic int bank_of(input longint w);
      int b;
      b = 0;
      for (int k = 0; k < WORD_W; k += BANK_W) b = b ^ int'((w >> k) & (BANKS - 1));
      return b;
    endfunction

    function automatic int row_of(input longint w);
      return int'(w >> BANK_W);
    endfunction

    function automatic logic [M_FOLD_W-1:0] fold_of(input longint w);
      logic [M_FOLD_W-1:0] f;
      f = M_FOLD_W'(row_of(w)) << BANK_W;
      f[BANK_W-1:0] = bank_of(w);
      return f;
    endfunction

    // word address of a bank and row
    // banks that the beats of a burst fall in, bit b for bank b
    function automatic logic [31:0] burst_banks(input longint start, input int len, input int size,
                                                input int burst);
      logic [31:0] m;
      m = '0;
      for (int n = 0; n <= len; n++) m[bank_of(axb_addr(start, len, size, burst, n) >> OFF_W)] = 1'b1;
      return m;
    endfunction

    function automatic longint word_at(input int bank, input int row);
      longint w;
      w = longint'(row) << BANK_W;
      return w | longint'(bank ^ bank_of(w));
    endfunction

    function automatic int col_of(input int i);
    `ifdef SK_HAVE_TABLES
      return sk_col_of(GF_M, ECC_T, DATA_W, i);
    `else
      if (!tables_warned) `SK_ERR(("model: sk_bch_tables.vh missing, column order unknown"));
      tables_warned = 1;
      return i;
    `endif
    endfunction

    function automatic logic [M_STORED_W-1:0] poison_pat();
    `ifdef SK_HAVE_TABLES
      return M_STORED_W'(sk_poison_pattern(GF_M, ECC_T, DATA_W));
    `else
      if (!tables_warned) `SK_ERR(("model: sk_bch_tables.vh missing, poison pattern unknown"));
      tables_warned = 1;
      return '0;
    `endif
    endfunction

    function automatic st_t default_state(input longint w);
      st_t s;
      s = '0;
      s.fsrc = fold_of(w);
      return sr_sync(s, w);  // repair hook: spare and stuck macro bits
    endfunction

    function automatic void touch(input longint w);
      if (!sts.exists(w)) sts[w].push_back(default_state(w));
    endfunction

    function automatic longint key_of(input longint w, input int p);
      return w * 4 + p;
    endfunction

    function automatic logic [DATA_W-1:0] merge(
        input logic [DATA_W-1:0] old, input logic [DATA_W-1:0] data, input logic [STRB_W-1:0] mask);
      logic [DATA_W-1:0] v;
      v = old;
      for (int b = 0; b < STRB_W; b++) if (mask[b]) v[b*8+:8] = data[b*8+:8];
      return v;
    endfunction

    function automatic int popc_stored(input logic [M_STORED_W-1:0] v);
      int n;
      n = 0;
      for (int i = 0; i < M_STORED_W; i++) n += v[i];
      return n;
    endfunction

    function automatic int popc_fold(input logic [M_FOLD_W-1:0] v);
      int n;
      n = 0;
      for (int i = 0; i < M_FOLD_W; i++) n += v[i];
      return n;
    endfunction

    // single upset or two upsets in physically adjacent columns
    function automatic bit single_or_adjacent(input logic [M_STORED_W-1:0] flips);
      int n;
      int c0;
      int c1;
      n = popc_stored(flips);
      if (n == 1) return 1;
      if (n != 2) return 0;
      c0 = -1;
      c1 = -1;
      for (int i = 0; i < M_STORED_W; i++) begin
        if (flips[i]) begin
          if (c0 < 0) c0 = col_of(i);
          else c1 = col_of(i);
        end
      end
      return (c0 - c1 == 1) || (c1 - c0 == 1);
    endfunction

    // stored error vector of a state
    function automatic logic [M_STORED_W-1:0] err_of(input st_t s);
      return s.flips ^ (s.poison ? poison_pat() : '0);
    endfunction

    function automatic logic [M_SYN_W-1:0] syn_of(input st_t s, input longint w);
      return gf_syndrome(err_of(s), s.fsrc ^ fold_of(w));
    endfunction

    // allowed decode outcomes of a state read at word w
    function automatic logic [4:0] classify(input st_t s, input longint w);
      return classify_at(s, fold_of(w));
    endfunction

    // classification against an explicit expected fold address
    function automatic logic [4:0] classify_at(input st_t s, input logic [M_FOLD_W-1:0] fold);
      logic [M_STORED_W-1:0] e;
      logic [  M_FOLD_W-1:0] fd;
      int                    weight;
      e = err_of(s);
      fd = s.fsrc ^ fold;
      weight = popc_stored(e) + popc_fold(fd);
      if (weight == 0) return 5'b00001;
      // repair hook: a spare read for a row it does not hold is decoded as the design does
      if (s.xdec && weight > ECC_T + 1) begin
        logic [M_STORED_W-1:0] fix;
        return 5'(1 << dec_exact(e, fd, fix));
      end
      if (gf_syndrome(e, fd) == gf_syndrome(poison_pat(), '0)) return 5'b10000;
      if (s.poison && fd == '0 && single_or_adjacent(s.flips)) return 5'b00100;
      if (weight <= ECC_T) return (fd != '0) ? 5'b01000 : 5'b00010;
      if (weight == ECC_T + 1) return 5'b01100;
      return OM_ANY;
    endfunction

    // outcome of stored-bit and fold-address errors alone
    function automatic logic [4:0] classify_err(input logic [M_STORED_W-1:0] flips, input bit poison,
                                                input logic [M_FOLD_W-1:0] ferr);
      st_t s;
      s = '0;
      s.flips = flips;
      s.poison = poison;
      s.fsrc = ferr;
      return classify_at(s, '0);
    endfunction

    function automatic bit is_bad(input logic [4:0] om);
      return (om & 5'b00011) == '0;
    endfunction

    // apply write id to a state of word w
    function automatic st_t apply(input st_t s, input int id, input longint w);
      st_t ns;
      wr_t x;
      logic [4:0] om;
      logic [M_STORED_W-1:0] e;
      logic [M_STORED_W-1:0] fix;
      logic [DATA_W-1:0] good;
      ns = s;
      x  = wrs[id];
      // a full write that an address fault sent to another row leaves this word as it was
      if (x.voided) return s;
      // repair hook: a remapped row's write lands in its spare, and its macro copy in the victim
      if (x.mvoided) begin
        ns.val    = x.data;
        ns.poison = 1'b0;
        ns.flips  = '0;
        ns.fsrc   = fold_of(w);
        ns.xdec   = 1'b0;
        return ns;
      end
      if (!x.partial) begin
        ns.val = x.data;
        ns.poison = 1'b0;
      end else if (x.dec_poison) begin
        // decoder hook: both reads flagged, the bytes go over the raw data as poison
        ns.val = merge(s.val ^ s.flips[DATA_W-1:0], x.data, x.mask);
        ns.poison = 1'b1;
        x.saw_bad = 1'b1;
        x.ev_dirty = 1'b1;
        wrs[id] = x;
      end else begin
        om = classify(s, w);
        good = s.val;
        // Past ECC_T + 1 errors the engine's decode is still one outcome, which the exact decoder
        // gives, so the word is poisoned or merged over the corrected data, never both.
        if (om == OM_ANY) begin
          e = err_of(s);
          om = 5'(1 << dec_exact(e, s.fsrc ^ fold_of(w), fix));
          good = s.val ^ e[DATA_W-1:0] ^ fix[DATA_W-1:0];
        end
        if (is_bad(om)) begin
          ns.val = merge(s.val ^ s.flips[DATA_W-1:0], x.data, x.mask);
          ns.poison = 1'b1;
          x.saw_bad = 1'b1;
        end else begin
          ns.val = merge(good, x.data, x.mask);
          ns.poison = 1'b0;
          x.saw_ok = 1'b1;
        end
        if (om != 5'b00001) x.ev_dirty = 1'b1;
        if (!x.ev_set) begin
          x.ev_set    = 1'b1;
          x.ev_xdec   = s.xdec;
          x.ev_flips  = s.flips;
          x.ev_fsrc   = s.fsrc;
          x.ev_poison = s.poison;
        end else if (x.ev_flips != s.flips || x.ev_fsrc != s.fsrc || x.ev_poison != s.poison) begin
          x.ev_multi = 1'b1;
        end
        wrs[id] = x;
      end
      ns.flips = '0;
      ns.fsrc  = fold_of(w);
      return sr_sync(ns, w);  // repair hook
    endfunction

    // a patrol or exit-pass write-back of a state: corrected rewritten, bad words poisoned over the
    // raw data, clean and poison words left
    function automatic st_t scrub_of(input st_t s, input longint w);
      st_t ns;
      logic [4:0] om;
      ns = s;
      om = classify(s, w);
      if (om == 5'b00001 || om == 5'b10000 || om == OM_ANY) return ns;
      if (om == 5'b00010) begin
        ns.flips = '0;
        ns.fsrc  = fold_of(w);
        return sr_sync(ns, w);  // repair hook
      end
      ns.val    = s.val ^ s.flips[DATA_W-1:0];
      ns.poison = 1'b1;
      ns.flips  = '0;
      ns.fsrc   = fold_of(w);
      return sr_sync(ns, w);
    endfunction

    // close the state set of word w under every pending write
    function automatic void expand(input longint w);
      bit seen[string];
      st_t work[$];
      st_t s;
      st_t ns;
      string k;
      for (int i = 0; i < sts[w].size(); i++) begin
        seen[$sformatf("%h", sts[w][i])] = 1;
        work.push_back(sts[w][i]);
      end
      while (work.size() != 0) begin
        s = work.pop_front();
        if (scrub_live && !pp_placed()) begin
          ns = scrub_of(s, w);
          k  = $sformatf("%h", ns);
          if (!seen.exists(k)) begin
            seen[k] = 1;
            sts[w].push_back(ns);
            work.push_back(ns);
          end
        end
        for (int q = 0; q < PORTS; q++) begin
          longint key;
          longint idx;
          key = key_of(w, q);
          if (!nwr.exists(key)) continue;
          idx = s.pre[q];
          if (idx < nwr[key]) begin
            ns = apply(s, pw[key][idx-pbase[key]], w);
            ns.pre[q] = idx + 1;
            k = $sformatf("%h", ns);
            if (!seen.exists(k)) begin
              seen[k] = 1;
              if (sts[w].size() >= max_states) begin
                `SK_ERR(("model: word 0x%0h has more than %0d possible states", w, max_states));
                return;
              end
              sts[w].push_back(ns);
              work.push_back(ns);
            end
          end
        end
      end
    endfunction

    function automatic int add_write(input longint w, input int port, input int bseq,
                                     input logic [DATA_W-1:0] data, input logic [STRB_W-1:0] mask);
      wr_t    x;
      longint key;
      int     id;
      touch(w);
      if (scrub_live && !pp_placed())
        for (int i = 0; i < sts[w].size(); i++)
        if (scrub_of(sts[w][i], w) != sts[w][i])
          make_uncertain("a write to a word with an error that the patrol may visit");
      x = '0;
      x.word = w;
      x.port = port;
      x.bseq = bseq;
      x.data = data;
      x.mask = mask;
      x.partial = (mask != '1);
      id = wr_next++;
      wrs[id] = x;
      key = key_of(w, port);
      if (!nwr.exists(key)) nwr[key] = 0;
      if (!pw.exists(key) || pw[key].size() == 0) pbase[key] = nwr[key];
      pw[key].push_back(id);
      nwr[key]++;
      if (x.partial) inj_rmw_partial(w, port, 1, id);  // injection hook
      dirty[w] = 1;
      pend_q[port].push_back('{bseq: bseq, word: w});
      expand(w);
      if (w == trace_word) begin
        $display("trace %0d: word 0x%0h write id %0d port %0d bseq %0d mask %h data %h, %0d states",
                 cycle, w, id, port, bseq, mask, data, sts[w].size());
        for (int i = 0; i < sts[w].size(); i++)
        $display(
            "trace   state %0d: pre %0d,%0d,%0d,%0d poison %0d flips %h val %h",
            i,
            sts[w][i].pre[0],
            sts[w][i].pre[1],
            sts[w][i].pre[2],
            sts[w][i].pre[3],
            sts[w][i].poison,
            sts[w][i].flips,
            sts[w][i].val
        );
      end
      return id;
    endfunction

    function automatic longint mand_index(input longint w, input int q, input longint bs);
      longint key;
      longint m;
      longint base;
      int     ids[$];
      key = key_of(w, q);
      if (!nwr.exists(key)) return 0;
      m = pbase.exists(key) ? pbase[key] : nwr[key];
      ids = pw[key];
      if (ids.size() != 0) base = pbase[key];
      foreach (ids[i]) if (wrs[ids[i]].bseq < bs) m = base + i + 1;
      return m;
    endfunction

    // per port, the b count still seen by reads in flight
    function automatic void b_floor(output longint fl[4]);
      for (int q = 0; q < 4; q++) fl[q] = bcount[q];
      for (int p = 0; p < PORTS; p++)
      for (int i = 0; i < rd_q[p].size(); i++)
      for (int q = 0; q < 4; q++) if (rd_q[p][i].bsnap[q] < fl[q]) fl[q] = rd_q[p][i].bsnap[q];
    endfunction

    function automatic void gc(input longint w);
      longint fl[4];
      b_floor(fl);
      gc_at(w, fl);
    endfunction

    // drop the states of word w that miss a write every read in flight must see, and the writes
    // that no state still waits for
    function automatic void gc_at(input longint w, input longint fl[4]);
      longint m[4];
      st_t    cur [$];
      st_t    keep[$];
      // repair hook: reads accepted before an install still index the writes of its states
      if (sr_gc_held(w)) return;
      for (int q = 0; q < PORTS; q++) m[q] = mand_index(w, q, fl[q]);
      cur = sts[w];
      foreach (cur[i]) begin
        bit ok;
        ok = 1;
        for (int q = 0; q < PORTS; q++) if (cur[i].pre[q] < m[q]) ok = 0;
        if (ok) keep.push_back(cur[i]);
      end
      if (keep.size() == 0) begin
        `SK_ERR(("model: word 0x%0h lost every state", w));
        gc_sweep = 1;
        return;
      end
      sts[w] = keep;
      for (int q = 0; q < PORTS; q++) begin
        longint key;
        longint lo;
        key = key_of(w, q);
        if (!nwr.exists(key)) continue;
        lo = keep[0].pre[q];
        foreach (keep[i]) if (keep[i].pre[q] < lo) lo = keep[i].pre[q];
        while (pw[key].size() != 0 && pbase[key] < lo) begin
          int id;
          id = pw[key].pop_front();
          // a repair's install can take in a write before its B, which still reads the record
          if (wrs[id].bseq < bcount[wrs[id].port]) wrs.delete(id);
          else wr_held[id] = 1;
          pbase[key]++;
        end
      end
      if (keep.size() == 1) begin
        bit busy;
        busy = 0;
        for (int q = 0; q < PORTS; q++)
        if (pw.exists(key_of(w, q)) && pw[key_of(w, q)].size() != 0) busy = 1;
        if (!busy) dirty.delete(w);
      end
    endfunction

    // The floor never falls and is the same for every word, since pruning changes no read or
    // b count. A word held by a repair's reads is retried until its reads are out.
    function automatic void gc_all();
      longint ws[$];
      longint fl[4];
      b_floor(fl);
      if (gc_sweep || sb_cyc.size() != 0) begin
        foreach (dirty[w]) ws.push_back(w);
        gc_sweep = 0;
      end
      for (int q = 0; q < 4; q++)
      while (pend_q[q].size() != 0 && pend_q[q][0].bseq < fl[q]) ws.push_back(pend_q[q].pop_front().word);
      foreach (ws[i]) if (dirty.exists(ws[i])) gc_at(ws[i], fl);
    endfunction

    // weight fields of requesters that do not exist read zero
    function automatic logic [31:0] wrr_mask(input int first);
      logic [31:0] m;
      m = '0;
      for (int r = 0; r < 8; r++) if (first + r < NREQ) m[4*r+:4] = 4'hf;
      return m;
    endfunction

    function automatic void reg_reset();
      cfg_lock        = 0;
      r_wrr0          = 32'h11111111 & wrr_mask(0);
      r_wrr1          = 32'h00000011 & wrr_mask(8);
      r_ce_thresh     = 16'h0010;
      r_scrub_period  = '0;
      r_scrub_backlog = 16'h0004;
      r_exit_mode     = '0;
      r_irq_spacing   = '0;
      r_irq_enable    = '0;
      r_scrub_enable  = 0;
      r_repair_auto   = 0;
      status          = '0;
      scrub_ever      = 0;
      scrub_live      = 0;
      scrub_unsettled = 0;
      late_known      = 1;
      passes_last     = 0;
      passes_read     = 0;
      bank_ret_known  = 0;
      bank_pass_known = 0;
      for (int b = 0; b < 32; b++) ce_count[b] = 0;
      ue_count     = 0;
      addr_count   = 0;
      poison_count = 0;
      amb_count    = 0;
      amb_ue       = 0;
      amb_addr     = 0;
      first_valid  = 0;
      last_valid   = 0;
      first_ev     = '0;
      last_ev      = '0;
      uncertain    = 0;
      events       = 0;
      inj_reset();  // injection hook
    endfunction

    function automatic void sat_inc(ref int c);
      if (c < 16'hffff) c++;
    endfunction

    function automatic void make_uncertain(input string why);
      if (!uncertain) $display("model: counters and captures no longer predicted: %s", why);
      uncertain = 1;
      uncertain_why = why;
    endfunction

    // record one decode event, due: cycle by which its alarm must be high, lo: cycle of its access
    // at the port (-1 where the caller gives events and writes in their order at the block)
    function automatic void event_in(input ev_t e, input longint due, input longint lo = -1);
      events++;
      el_event(e, due, lo);  // injection hook: repeat-address detection
      case (e.om)
        5'b00010: begin
          sat_inc(ce_count[e.bank]);
          if (r_ce_thresh != 0 && ce_count[e.bank] >= r_ce_thresh && !status[0]) begin
            status[0] = 1'b1;
            tb.u_safety.expect_by(0, due, "correctable count reached CE_THRESH");
          end
        end
        5'b00100: sat_inc(ue_count);
        5'b01000: sat_inc(addr_count);
        5'b10000: sat_inc(poison_count);
        5'b01100: amb_count++;
        default:  make_uncertain("an event of unpredictable outcome");
      endcase
      if ((e.om & 5'b01100) != 0 && (e.om & 5'b10011) == 0) begin
        if (!status[1]) tb.u_safety.expect_by(1, due, "uncorrectable or address error");
        status[1] = 1'b1;
      end
      // the captures are taken with the repeat list, in the order of the decode cycles
    endfunction

    function automatic ev_t make_event(input st_t s, input longint w, input int source,
                                       input logic [4:0] om);
      ev_t e;
      e.bank   = bank_of(w);
      e.fold   = fold_of(w);
      e.syn    = syn_of(s, w);
      e.om     = om;
      e.source = source;
      return e;
    endfunction

    function automatic bit in_cube(input longint a);
      return a < CUBE_BYTES;
    endfunction

    function automatic void close_group(input int p, input int i);
      if (wb_q[p][i].gopen && wb_q[p][i].gmask != '0 && !wb_q[p][i].illegal && !wb_q[p][i].decerr) begin
        int id;
        id = add_write(wb_q[p][i].gword, p, wb_q[p][i].bseq, wb_q[p][i].gdata, wb_q[p][i].gmask);
        bwids[longint'(p)*64'h1_0000_0000+wb_q[p][i].bseq].push_back(id);
        if (wb_q[p][i].gmask == '1) inj_port_write(p, wb_q[p][i].gword, id);  // injection hook
      end
      wb_q[p][i].gopen = 0;
      wb_q[p][i].gmask = '0;
      wb_q[p][i].gdata = '0;
    endfunction

    function automatic void w_beat(input int p, input logic [DATA_W-1:0] d,
                                   input logic [STRB_W-1:0] s, input bit last);
      int i;
      int n;
      longint a;
      longint wd;
      logic [STRB_W-1:0] lanes;
      i = w_ptr[p];
      if (i >= wb_q[p].size()) begin
        `SK_ERR(("model: port %0d w beat with no accepted aw", p));
        return;
      end
      n = wb_q[p][i].beat;
      wb_q[p][i].beat++;
      if (wb_q[p][i].draining) begin
        if (last) begin
          wb_q[p][i].wdone = 1;
          w_ptr[p]++;
        end
        return;
      end
      a = axb_addr(wb_q[p][i].addr, wb_q[p][i].len, wb_q[p][i].size, wb_q[p][i].burst, n);
      wd = a >> OFF_W;
      lanes = axb_lanes(wb_q[p][i].addr, wb_q[p][i].len, wb_q[p][i].size, wb_q[p][i].burst, n);
      if (wb_q[p][i].gopen && wb_q[p][i].gword != wd) close_group(p, i);
      wb_q[p][i].gopen = 1;
      wb_q[p][i].gword = wd;
      for (int b = 0; b < STRB_W; b++) begin
        if (s[b] && lanes[b]) begin
          wb_q[p][i].gmask[b] = 1'b1;
          wb_q[p][i].gdata[b*8+:8] = d[b*8+:8];
        end
      end
      // the group ends where the next beat leaves the word or the burst ends
      if (n == wb_q[p][i].len || last || (axb_addr(
              wb_q[p][i].addr, wb_q[p][i].len, wb_q[p][i].size, wb_q[p][i].burst, n + 1
          ) >> OFF_W) != wd)
        close_group(p, i);
      if (last && n < wb_q[p][i].len) begin
        wb_q[p][i].framing = 1;
        wb_q[p][i].wdone   = 1;
        w_ptr[p]++;
      end else if (n == wb_q[p][i].len) begin
        if (last) begin
          wb_q[p][i].wdone = 1;
          w_ptr[p]++;
        end else begin
          wb_q[p][i].framing  = 1;
          wb_q[p][i].draining = 1;
        end
      end
    endfunction

    function automatic void b_resp(input int p, input int id, input logic [1:0] resp);
      wb_t    x;
      bit     may_ok;
      bit     may_slv;
      int     wids    [$];
      longint bk;
      if (wb_q[p].size() == 0) begin
        `SK_ERR(("model: port %0d b with no write outstanding", p));
        return;
      end
      x = wb_q[p].pop_front();
      if (w_ptr[p] > 0) w_ptr[p]--;
      if (trace_word >= 0 && x.addr >> OFF_W <= trace_word && trace_word <= (x.addr >> OFF_W) + x.len)
        $display("trace %0d: port %0d b id %0h bseq %0d resp %0d", cycle, p, id, x.bseq, resp);
      bk = longint'(p) * 64'h1_0000_0000 + x.bseq;
      if (bwids.exists(bk)) begin
        wids = bwids[bk];
        bwids.delete(bk);
      end
      b_checked++;
      if (!x.wdone) `SK_ERR(("model: port %0d b for id %0h before its last w beat", p, x.id));
      if (id != x.id) `SK_ERR(("model: port %0d bid %0h, expected %0h (aw order)", p, id, x.id));
      may_ok  = 1;
      may_slv = 0;
      if (x.decerr) begin
        if (resp != R_DECERR)
          `SK_ERR(
              ("model: port %0d bresp %0d for a burst at 0x%0h outside the cube, expected DECERR",
                 p, resp, x.addr));
      end else if (x.illegal || x.framing) begin
        if (resp != R_SLVERR)
          `SK_ERR(
              ("model: port %0d bresp %0d for an %s burst at 0x%0h, expected SLVERR", p, resp,
                 x.illegal ? "illegal" : "ill-framed", x.addr));
      end else begin
        foreach (wids[k]) begin
          wr_t w;
          w = wrs[wids[k]];
          if (w.partial && w.saw_bad) may_slv = 1;
          if (w.partial && w.saw_bad && !w.saw_ok) may_ok = 0;
        end
        if (!((resp == R_OKAY && may_ok) || (resp == R_SLVERR && may_slv)))
          `SK_ERR(
              ("model: port %0d bresp %0d for id %0h at 0x%0h, expected %s", p, resp, x.id, x.addr,
                 may_ok ? (may_slv ? "OKAY or SLVERR" : "OKAY") : "SLVERR"));
      end
      // read-modify-write decode events of the burst; full writes were taken at their banks
      begin
        longint rd_at[$];
        longint wr_at[$];
        foreach (wids[k]) begin
          longint rc;
          longint wc;
          rc = -1;
          wc = -1;
          if (wrs[wids[k]].partial) void'(inj_rmw_pair(wrs[wids[k]].word, rc, wc));  // injection hook
          rd_at.push_back(rc);
          wr_at.push_back(wc);
        end
        foreach (wids[k]) begin
          if (!wrs[wids[k]].partial || (wrs[wids[k]].ev_early && !wrs[wids[k]].ev_multi)) continue;
          // injection hook: the engine's decode
          rmw_event(wids[k], (rd_at[k] >= 0) ? rd_at[k] + EL_EVENT_LAG : -1, b_present[p] + 3,
                    x.acc_cycle);
        end
        foreach (wids[k])
        if (wrs[wids[k]].partial || !inj_mon) begin
          el_exact = wr_at[k];  // injection hook: rewritten flags
          el_written(wrs[wids[k]].word, x.acc_cycle, p);
          el_exact = -1;
        end
      end
      foreach (wids[k]) if (wrs[wids[k]].partial) inj_rmw_partial(wrs[wids[k]].word, p, -1, wids[k]);  // injection hook
      foreach (wids[k]) if (wrs[wids[k]].partial) sr_write_banked(wids[k], cycle);  // repair hook
      bcount[p]++;
      foreach (wids[k])
      if (wr_held.exists(wids[k])) begin
        wrs.delete(wids[k]);
        wr_held.delete(wids[k]);
      end
    endfunction

    // The engine's read event of partial write id, decoded in cycle at, or at -1 where the model
    // does not know that cycle. A write that may have met different stored errors has no single
    // event, so the counts are no longer predicted.
    function automatic void rmw_event(input int id, input longint at, input longint due,
                                      input longint lo);
      wr_t        w;
      st_t        s;
      logic [4:0] om;
      w = wrs[id];
      if (!w.ev_set) return;
      if (w.ev_multi) begin
        make_uncertain("a partial write that may have met different stored errors");
        el_mark(fold_of(w.word), "a partial write that may have met different errors");  // injection hook
        return;
      end
      s = '0;
      s.flips = w.ev_flips;
      s.fsrc = w.ev_fsrc;
      s.poison = w.ev_poison;
      s.xdec = w.ev_xdec;
      om = classify(s, w.word);
      el_exact = at;
      if (om != 5'b00001) event_in(make_event(s, w.word, PORTS, om), due, lo);
      el_exact = -1;
    endfunction

    // the monitor placed the engine's read of partial write id, so its event is taken in its
    // decode cycle rather than at the B, which may come later than the interrupt it raises
    function automatic void rmw_event_early(input int id, input longint at);
      wr_t x;
      if (!wrs.exists(id) || !wrs[id].ev_set) return;
      x = wrs[id];
      x.ev_early = 1'b1;
      wrs[id] = x;
      rmw_event(id, at, at + 4, -1);
    endfunction

    // ---------------------------------------------------------------------------------------------
    // read beats
    function automatic void r_beat(input int p, input int id, input logic [DATA_W-1:0] d,
                                   input logic [1:0] resp, input bit last, input bit poison);
      rd_t    x;
      int     n;
      longint a;
      longint w;
      bit     matched;
      bit     ev_have;
      ev_t    ev;
      int     inj_rb;
      bit     df_flag;
      bit     xdec_okay;
      xdec_okay = 0;
      inj_rb = inj_rbeat(p, d, resp, poison);  // injection hook
      df_flag = df_rbeat(p);  // decoder hook
      if (rd_q[p].size() == 0) begin
        `SK_ERR(("model: port %0d r beat with no read outstanding", p));
        return;
      end
      x = rd_q[p][0];
      n = x.beat;
      rd_q[p][0].beat++;
      beats_checked++;
      if (id != x.id) `SK_ERR(("model: port %0d rid %0h, expected %0h (ar order)", p, id, x.id));
      if (last != (n == x.len))
        `SK_ERR(("model: port %0d rlast %0d on beat %0d of %0d", p, last, n, x.len + 1));
      if (x.decerr || x.illegal) begin
        if (resp != (x.decerr ? R_DECERR : R_SLVERR) || poison || d != '0)
          `SK_ERR(
              ("model: port %0d beat %0d of %s read at 0x%0h: resp %0d poison %0d data %0s",
                 p, n, x.decerr ? "outside" : "illegal", x.addr, resp, poison,
                 d == '0 ? "zero" : "nonzero"));
      end else begin
        st_t cand[$];
        a = axb_addr(x.addr, x.len, x.size, x.burst, n);
        w = a >> OFF_W;
        touch(w);
        // decoder hook: a beat flagged by the comparison is SLVERR with poison and no event
        if (df_flag) begin
          df_check_beat(p, id, n, w, resp, poison);
          sr_read_done(w);
          if (last) void'(rd_q[p].pop_front());
          return;
        end
        begin
          st_t    seen[$];
          longint m   [4];
          // repair hook: a read accepted at the bank before an install saw the macro row
          sr_read_states(w, inj_rx_acc[p], seen);
          for (int q = 0; q < PORTS; q++) m[q] = mand_index(w, q, x.bsnap[q]);
          for (int i = 0; i < seen.size(); i++) begin
            bit ok;
            ok = 1;
            for (int q = 0; q < PORTS; q++) if (seen[i].pre[q] < m[q]) ok = 0;
            if (ok) cand.push_back(seen[i]);
          end
        end
        if (inj_rb >= 0) inj_cand(p, inj_rb, w, cand);  // injection hook
        matched = 0;
        ev_have = 0;
        if (w == trace_word)
          $display(
              "trace %0d: word 0x%0h read port %0d resp %0d poison %0d data %h, %0d candidates",
              cycle,
              w,
              p,
              resp,
              poison,
              d,
              cand.size()
          );
        foreach (cand[i]) begin
          logic [4:0] om;
          bit hit;
          logic [4:0] eom;
          om  = classify(cand[i], w);
          hit = 0;
          if (resp == R_OKAY && !poison) begin
            if (om == OM_ANY) hit = 1;
            else if ((om & 5'b00011) != 0 && d == cand[i].val) hit = 1;
            // repair hook: a spare that holds another row's word never reads OKAY
            if (cand[i].xdec && cand[i].fsrc != fold_of(w)) begin
              hit = 0;
              xdec_okay = 1;
            end
            eom = om & 5'b00011;
          end else if (resp == R_SLVERR && poison) begin
            hit = (om & OM_BAD) != 0;
            eom = om & OM_BAD;
          end
          if (hit) begin
            ev_t e;
            e = inj_ev(p, make_event(cand[i], w, inj_src(p, inj_rb), (eom == OM_ANY) ? OM_ANY : eom));  // injection hook
            if (!matched) begin
              ev = e;
              ev_have = (eom != 5'b00001);
            end else if (e != ev) begin
              if (ev_have || eom != 5'b00001) begin
                make_uncertain("a read that matched several states");
                el_mark(ev.fold, "a read that matched several states");  // injection hook
                el_mark(e.fold, "a read that matched several states");
              end
            end
            matched = 1;
          end
        end
        if (!matched && xdec_okay)
          `SK_ERR(("model: port %0d read of word 0x%0h returned OKAY from a spare that holds another row's word",
                   p, w));
        if (!matched) begin
          string exp;
          exp = "";
          foreach (cand[i]) begin
            logic [4:0] om;
            om  = classify(cand[i], w);
            exp = {exp, $sformatf(" [outcomes %b data %h]", om, cand[i].val)};
            if (i >= 3) break;
          end
          `SK_ERR(
              ("model: port %0d read id %0h beat %0d word 0x%0h (bank %0d row %0d): resp %0d poison %0d data %h; expected one of%s",
                 p, id, n, w, bank_of(
              w), row_of(w), resp, poison, d, exp));
        end else if (ev_have) begin
          // injection hook: the decode cycle, from the beat's bank accept
          el_exact = (inj_rx_acc[p] >= 0) ? inj_rx_acc[p] + EL_EVENT_LAG : -1;
          el_noreq = inj_rx_flip[p];  // repair hook: a flipped row makes no repair request
          event_in(ev, r_present[p] + 3, x.acc_cycle);
          el_exact = -1;
          el_noreq = 0;
        end
      end
      if (!x.decerr && !x.illegal) sr_read_done(axb_addr(x.addr, x.len, x.size, x.burst, n) >> OFF_W);
      if (last) begin
        void'(rd_q[p].pop_front());
      end
    endfunction

    // ---------------------------------------------------------------------------------------------
    // monitor
    function automatic void reset_all();
      sts.delete();
      pw.delete();
      pbase.delete();
      nwr.delete();
      wrs.delete();
      wr_held.delete();
      dirty.delete();
      for (int q = 0; q < 4; q++) pend_q[q].delete();
      gc_sweep = 0;
      bwids.delete();
      bank_run_known = 0;
      wr_next = 0;
      for (int p = 0; p < 4; p++) begin
        rd_q[p].delete();
        wb_q[p].delete();
        w_ptr[p] = 0;
        aw_seq[p] = 0;
        bcount[p] = 0;
        r_present[p] = 0;
        b_present[p] = 0;
      end
      reg_reset();
    endfunction

    // every codeword of the model's encoder has a zero syndrome
    function automatic void self_check();
      for (int k = 0; k < 8; k++) begin
        logic [  DATA_W-1:0] d;
        logic [M_FOLD_W-1:0] f;
        for (int b = 0; b < DATA_W; b += 32) d[b+:32] = $urandom();
        for (int b = 0; b < M_FOLD_W; b++) f[b] = $urandom_range(1);
        if (gf_syndrome(gf_encode(d, f), f) != '0)
          $fatal(1, "model: encoder word of data %h fold %h has a nonzero syndrome", d, f);
      end
    endfunction

    // registers
    function automatic bit quiet();
      for (int p = 0; p < PORTS; p++) if (rd_q[p].size() != 0 || wb_q[p].size() != 0) return 0;
      return 1;
    endfunction

    function automatic bit is_config(input logic [11:0] a);
      case (a)
        12'h008, 12'h010, 12'h014, 12'h018, 12'h01c, 12'h020, 12'h024, 12'h028, 12'h02c, 12'h030,
            12'h200, 12'h260:
        return 1;
        default: return 0;
      endcase
    endfunction

    // registers a write can change
    function automatic bit is_writable(input logic [11:0] a);
      if (is_config(a)) return 1;
      case (a)
        12'h040, 12'h048, 12'h04c, 12'h050, 12'h054, 12'h05c, 12'h06c, 12'h204, 12'h214, 12'h240,
            12'h264:
        return 1;
        default: ;
      endcase
      return a >= 12'h100 && a < 12'h100 + 4 * BANKS;
    endfunction

    function automatic bit is_mapped(input logic [11:0] a);
      if (is_config(a)) return 1;
      case (a)
        12'h000, 12'h004, 12'h034, 12'h038, 12'h03c, 12'h040, 12'h044, 12'h048, 12'h04c, 12'h050,
        12'h054, 12'h058, 12'h05c, 12'h060, 12'h064, 12'h068, 12'h06c, 12'h070, 12'h074, 12'h078,
        12'h204, 12'h208, 12'h20c, 12'h210, 12'h214, 12'h220, 12'h224, 12'h228, 12'h22c, 12'h300,
        12'h304, 12'h308, 12'h240, 12'h244, 12'h248, 12'h24c, 12'h250, 12'h264, 12'h268:
        return 1;
        default: ;
      endcase
      if (a >= 12'h100 && a < 12'h100 + 4 * BANKS && a[1:0] == 2'b00) return 1;
      if (a >= 12'h180 && a < 12'h1a0) return 1;
      if (a >= 12'h400 && a < 12'h400 + 4 * BANKS * SPARE_ROWS) return 1;
      return 0;
    endfunction

    function automatic logic [31:0] strobed(input logic [31:0] old, input logic [31:0] data,
                                            input logic [3:0] strb);
      logic [31:0] v;
      v = old;
      for (int b = 0; b < 4; b++) if (strb[b]) v[b*8+:8] = data[b*8+:8];
      return v;
    endfunction

    function automatic logic [31:0] info_of(input ev_t e, input logic [2:0] code);
      return {1'b1, 23'h0, 4'(e.source), 1'b0, code};
    endfunction

    function automatic logic [5:0] alarm_levels();
      logic [5:0] a;
      a[2:0] = status[2:0];
      a[3]   = status[3] | status[7];
      a[4]   = el_irq_level(el_irq_cond());  // injection hook: spacing
      a[5]   = df_status_now();  // decoder hook
      return a;
    endfunction

    // compare one capture register read
    function automatic void check_capture(input logic [11:0] a, input logic [31:0] v);
      bit  valid;
      ev_t e;
      valid = (a < 12'h070) ? first_valid : last_valid;
      e     = (a < 12'h070) ? first_ev : last_ev;
      if (uncertain || scrub_unsettled || !quiet()) return;
      if (!valid) begin
        if (v != 0) `SK_ERR(("model: empty capture register 0x%03h read 0x%0h, expected 0", a, v));
        return;
      end
      case (a[3:0])
        4'h0:
        if (valid && v != 32'(e.fold))
          `SK_ERR(("model: capture address 0x%03h read 0x%0h, expected 0x%0h", a, v, e.fold));
        4'h4:
        if (valid && v != 32'(e.syn))
          `SK_ERR(("model: capture syndrome 0x%03h read 0x%0h, expected 0x%0h", a, v, e.syn));
        4'h8: begin
          if (v[31] != valid)
            `SK_ERR(("model: capture 0x%03h valid %0d, expected %0d", a, v[31], valid));
          if (valid) begin
            if (v[2:0] > 4 || !e.om[v[2:0]])
              `SK_ERR(("model: capture 0x%03h outcome %0d, expected one of %b", a, v[2:0], e.om));
            if (v[7:4] != e.source)
              `SK_ERR(("model: capture 0x%03h source %0d, expected %0d", a, v[7:4], e.source));
          end
        end
        default: ;
      endcase
    endfunction

    function automatic void apb_xfer();
      logic [11:0] a;
      logic        exp_err;
      logic [31:0] exp;
      bit          chk;
      logic [ 4:0] known;
      a = {paddr[11:2], 2'b00};
      known = el_alarms_known();  // injection hook
      apb_checks++;
      if (pwrite) inj_apb_write_seen(a);  // injection hook
      if (el_apb_xfer(a)) return;  // injection hook
      if (df_apb_xfer(a)) return;  // decoder hook
      if (!pwrite && !pslverr && ch_apb_read(a)) return;  // chirp hook
      if (a >= 12'h080 && a < 12'h100) begin
        inj_apb_xfer(a);
        return;
      end
      exp_err = !is_mapped(a);
      if (pwrite && is_config(a) && cfg_lock) exp_err = 1;
      if (pwrite && is_writable(a) && !pprot[0]) exp_err = 1;
      if (pslverr !== exp_err)
        `SK_ERR(
            ("model: apb %s 0x%03h prot %b pslverr %0d, expected %0d", pwrite ? "write" : "read",
               a, pprot, pslverr, exp_err));
      if (exp_err) return;
      if (pwrite) begin
        df_note_write(a);  // decoder hook: STATUS and capture clears
        case (a)
          12'h008: if (pstrb[0] && pwdata[0]) cfg_lock = 1;
          12'h010: r_wrr0 = strobed(r_wrr0, pwdata, pstrb) & wrr_mask(0);
          12'h014: r_wrr1 = strobed(r_wrr1, pwdata, pstrb) & wrr_mask(8);
          12'h018: r_ce_thresh = 16'(strobed({16'h0, r_ce_thresh}, pwdata, pstrb));
          12'h01c: r_scrub_period = 24'(strobed({8'h0, r_scrub_period}, pwdata, pstrb));
          12'h020: r_scrub_backlog = 16'(strobed({16'h0, r_scrub_backlog}, pwdata, pstrb));
          12'h024:
          r_exit_mode = strobed(r_exit_mode, pwdata, pstrb) &
              ((BANKS == 32) ? 32'hffffffff : ((32'h1 << BANKS) - 1));
          12'h028: r_irq_spacing = 16'(strobed({16'h0, r_irq_spacing}, pwdata, pstrb));
          12'h02c: r_irq_enable = 9'(strobed({23'h0, r_irq_enable}, pwdata, pstrb));
          12'h030: begin
            r_scrub_enable = pstrb[0] ? pwdata[0] : r_scrub_enable;
            ch_ctrl_write();  // chirp hook
          end
          12'h260: ch_align_write();  // chirp hook
          12'h264: ch_forced_write();  // chirp hook
          12'h040: begin
            if (pstrb[0] && pwdata[2]) el_before_write("a STATUS write", 3);  // injection hook
            if (pstrb[0]) status[5:0] = status[5:0] & ~pwdata[5:0];
            // injection hook: a hard fault counted in this cycle or later sets HARD_FAULT again
            if (pstrb[0] && pwdata[2] && el_hard_since(cycle, 3) != 0) status[2] = 1'b1;
            if (pstrb[0]) sr_status_clear(pwdata[7:6]);  // repair hook
          end
          12'h200: begin
            if (pstrb[0]) r_repair_auto = pwdata[0];
            sr_auto_written();
          end
          12'h204: if (pstrb != 0) sr_command(strobed(32'h0, pwdata, pstrb));
          12'h214: if (pstrb != 0) sr_dropped_clear();
          12'h048: if (pstrb != 0) ue_count = 0;
          12'h04c: if (pstrb != 0) addr_count = 0;
          12'h050: if (pstrb != 0) poison_count = 0;
          12'h06c: begin
            if (pstrb[0] && pwdata[1:0] != 0 && el_held())
              make_uncertain("a capture clear while earlier events were still in flight");
            if (pstrb[0] && pwdata[0]) first_valid = 0;
            if (pstrb[0] && pwdata[1]) last_valid = 0;
          end
          default:
          if (a >= 12'h100 && a < 12'h100 + 4 * BANKS && pstrb != 0) ce_count[(a-12'h100)>>2] = 0;
        endcase
        // a clear of one count leaves the other's share of the events of either outcome
        if (a == 12'h048 && pstrb != 0) begin
          amb_addr += amb_count;
          amb_ue    = 0;
          amb_count = 0;
        end
        if (a == 12'h04c && pstrb != 0) begin
          amb_ue   += amb_count;
          amb_addr  = 0;
          amb_count = 0;
        end
        if (a == 12'h030 || a == 12'h01c) scrub_update();
        return;
      end
      chk = 1;
      exp = '0;
      case (a)
        12'h000: exp = 32'h534B4543;
        12'h004: exp = {16'(DATA_W), 4'(ECC_T), 4'(PORTS), 8'(BANKS)};
        12'h008: exp = {31'h0, cfg_lock};
        12'h010: exp = r_wrr0;
        12'h014: exp = r_wrr1;
        12'h018: exp = {16'h0, r_ce_thresh};
        12'h01c: exp = {8'h0, r_scrub_period};
        12'h020: exp = {16'h0, r_scrub_backlog};
        12'h024: exp = r_exit_mode;
        12'h028: exp = {16'h0, r_irq_spacing};
        12'h02c: exp = {23'h0, r_irq_enable};
        12'h030: exp = {30'h0, ch_r_align, r_scrub_enable};
        12'h260: exp = ch_align_reg();  // chirp hook
        12'h034: begin
          chk = 0;
          check_passes(prdata);
        end
        12'h038: begin
          exp = 0;
          chk = !scrub_ever;
          if (scrub_ever) ch_last_read(prdata);  // chirp hook
        end
        12'h03c: begin
          chk = 0;
          if (prdata[29:WORD_W] != 0 || prdata[31] != scrub_on())
            `SK_ERR(("model: SCRUB_POS 0x%08h, expected reserved bits zero and patrol on %0d",
                     prdata, scrub_on()));
          ch_read(1, {31'h0, prdata[30]});  // chirp hook: the window
        end
        12'h040: begin
          exp = {24'h0, status};
          // repair hook: REPAIR_REFUSED and REMAP_PARITY are checked in the order of the repair unit
          sr_read(a, prdata);
          exp[7:6] = prdata[7:6];
          // decoder hook: DEC_FAULT where no event is near the read
          if (!df_status_at(longint'(cycle) - 1, exp[8])) exp[8] = prdata[8];
          chk = quiet() && !uncertain && !scrub_unsettled;
          if (!late_known) begin
            exp[5] = prdata[5];
            if (prdata[5] !== 1'b0 && prdata[5] !== 1'b1) exp[5] = 1'b0;
          end
          // injection hook: hard faults no longer predicted
          if (!known[2] && (prdata[2] === 1'b0 || prdata[2] === 1'b1)) exp[2] = prdata[2];
        end
        12'h044: begin
          exp = {26'h0, alarm_levels()};
          for (int i = 0; i < 5; i++)
          if (!known[i] && (prdata[i] === 1'b0 || prdata[i] === 1'b1)) exp[i] = prdata[i];
          if (!df_status_at(longint'(cycle) - 1, exp[5])) exp[5] = prdata[5];
          chk = quiet() && !uncertain && !scrub_unsettled && (late_known || !r_irq_enable[5]);
        end
        // hard-fault values are predicted with the injection unit
        12'h054, 12'h058, 12'h05c: chk = 0;
        12'h200: exp = {31'h0, r_repair_auto};
        12'h204: chk = 0;
        12'h208, 12'h20c, 12'h210, 12'h214, 12'h220, 12'h224, 12'h228, 12'h22c: begin
          chk = 0;
          sr_read(a, prdata);
        end
        12'h048, 12'h04c: begin
          chk = 0;
          if (quiet() && !uncertain && !scrub_unsettled) begin
            int v;
            int hi;
            v  = (a == 12'h048) ? ue_count : addr_count;
            hi = v + amb_count + ((a == 12'h048) ? amb_ue : amb_addr);
            if (hi > 16'hffff) hi = 16'hffff;
            if (prdata[31:16] != 0 || prdata[15:0] < v || prdata[15:0] > hi)
              `SK_ERR(
                  ("model: %s read %0d, expected %0d to %0d", a == 12'h048 ? "UE_COUNT" : "ADDR_COUNT",
                     prdata, v, hi));
          end
        end
        12'h050: begin
          exp = {16'h0, 16'(poison_count)};
          chk = quiet() && !uncertain && !scrub_unsettled;
        end
        12'h060, 12'h064, 12'h068, 12'h070, 12'h074, 12'h078: begin
          chk = 0;
          check_capture(a, prdata);
        end
        12'h06c: chk = 0;
        12'h300: begin
          exp = bank_run_expect;
          chk = bank_run_known;
        end
        12'h304: begin
          exp = bank_ret_expect;
          chk = bank_ret_known;
        end
        12'h308: begin
          exp = bank_pass_expect;
          chk = bank_pass_known;
        end
        default: begin
          if (a >= 12'h180 && a < 12'h1a0) begin
            chk = 0;
          end else if (a >= 12'h400) begin
            chk = 0;
            sr_read(a, prdata);
          end else begin
          exp = {16'h0, 16'(ce_count[(a-12'h100)>>2])};
          chk = quiet() && !uncertain && !scrub_unsettled;
          end
        end
      endcase
      if (chk && prdata !== exp)
        `SK_ERR(("model: apb read 0x%03h returned 0x%08h, expected 0x%08h", a, prdata, exp));
    endfunction

    // ue and addr counters read together
    function automatic void check_ue_sum(input int ue, input int ad);
      bit split;
      if (uncertain || scrub_unsettled) return;
      // each count saturates on its own, so some split of the events of either outcome must
      // give both values
      split = 0;
      for (int x = 0; x <= amb_count && !split; x++) begin
        int u;
        int d;
        int uh;
        int dh;
        u  = ue_count + x;
        d  = addr_count + amb_count - x;
        uh = u + amb_ue;
        dh = d + amb_addr;
        if (u > 16'hffff) u = 16'hffff;
        if (d > 16'hffff) d = 16'hffff;
        if (uh > 16'hffff) uh = 16'hffff;
        if (dh > 16'hffff) dh = 16'hffff;
        if (ue >= u && ue <= uh && ad >= d && ad <= dh) split = 1;
      end
      if (!split)
        `SK_ERR(
            ("model: UE_COUNT %0d + ADDR_COUNT %0d, expected %0d + %0d with %0d either way, %0d and %0d in one alone",
               ue, ad, ue_count, addr_count, amb_count, amb_ue, amb_addr));
    endfunction

    // alarm pins against the prediction, when nothing is in flight
    function automatic void check_alarms();
      logic [5:0] lv;
      logic [5:0] known;
      bit         dv;
      lv    = {alarm_dec, irq, alarm_cfg, alarm_hard, alarm_ue, alarm_ce};
      known = {df_status_at(longint'(cycle), dv), el_alarms_known()};  // injection hook
      if (df_irq_unsure()) known[4] = 1'b0;
      if (uncertain || scrub_unsettled || (!late_known && r_irq_enable[5])) return;
      if ((lv & known) !== (alarm_levels() & known))
        `SK_ERR(("model: alarms {dec, irq, cfg, hard, ue, ce} = %b, expected %b", lv, alarm_levels()));
    endfunction

    // ---------------------------------------------------------------------------------------------
    // backdoor bookkeeping for tests, the tb changes the macro
    function automatic bit word_quiet(input longint w);
      touch(w);
      return sts[w].size() == 1 && !dirty.exists(w);
    endfunction

    function automatic void flip_stored(input longint w, input int i);
      touch(w);
      if (!word_quiet(w)) `SK_ERR(("model: backdoor flip on word 0x%0h with writes in flight", w));
      // repair hook: the backdoor reaches the macro row, which a remapped row does not read
      if (sr_spare_of(w) >= 0) sts[w][0].mflips[i] = ~sts[w][0].mflips[i];
      else sts[w][0].flips[i] = ~sts[w][0].flips[i];
      if (scrub_live) expand(w);
      if (w == trace_word) $display("trace %0d: word 0x%0h flip stored bit %0d", cycle, w, i);
    endfunction

    // a quiet word holding a clean codeword
    function automatic bit word_clean(input longint w);
      touch(w);
      return word_quiet(
          w
      ) && sts[w][0].flips == '0 && !sts[w][0].poison && sts[w][0].fsrc == fold_of(
          w
      );
    endfunction

    // the stored codeword of word src copied over word dst
    function automatic void copy_stored(input longint src, input longint dst);
      st_t s;
      touch(src);
      touch(dst);
      if (!word_quiet(src) || !word_quiet(dst))
        `SK_ERR(("model: backdoor copy 0x%0h to 0x%0h with writes in flight", src, dst));
      s = sts[src][0];
      s.pre = sts[dst][0].pre;
      sts[dst][0] = s;
      if (scrub_live) expand(dst);
    endfunction

    // expected stored word of a quiet word's macro row in logical bit order
    function automatic logic [M_STORED_W-1:0] stored_of(input longint w);
      st_t s;
      touch(w);
      s = sr_macro_view(sts[w][0], w);  // repair hook
      return gf_encode(s.val, s.fsrc) ^ err_of(s);
    endfunction

    // ---------------------------------------------------------------------------------------------
    // patrol, exit passes and fills
    function automatic bit scrub_on();
      return r_scrub_enable && r_scrub_period != 0;
    endfunction

    // the patrol turned on: every word with an error may be written back from now on
    function automatic void scrub_update();
      longint ws[$];
      if (!scrub_on() || scrub_live) return;
      scrub_ever      = 1;
      scrub_live      = 1;
      scrub_unsettled = 1;
      late_known      = 0;
      pp_start();  // patrol hook: placed at its accesses, or its events taken when it is settled
      foreach (sts[w]) ws.push_back(w);
      foreach (ws[i]) expand(ws[i]);
      sr_gate_note();  // repair hook: patrol events are not placed, so neither are their requests
    endfunction

    function automatic void check_passes(input logic [31:0] v);
      if (!scrub_ever && v != 0)
        `SK_ERR(("model: SCRUB_PASSES %0d with the patrol never on since reset", v));
      if (v < passes_last)
        `SK_ERR(("model: SCRUB_PASSES went back from %0d to %0d", passes_last, v));
      passes_last = v;
      passes_read = v;
    endfunction

    // states of word w that are not the write-back image of another state
    function automatic void base_states(input longint w, output st_t base[$]);
      base.delete();
      for (int i = 0; i < sts[w].size(); i++) begin
        bit image;
        image = 0;
        for (int j = 0; j < sts[w].size(); j++)
        if (j != i && sts[w][j] != sts[w][i] && scrub_of(sts[w][j], w) == sts[w][i]) image = 1;
        if (!image) base.push_back(sts[w][i]);
      end
    endfunction

    // the test knows the patrol is off and made exactly visits passes over every word below upto
    // since it was turned on, skipping the banks in skip; its events are added in visiting order
    function automatic void patrol_settle(input int visits, input logic [31:0] skip = 0,
                                         input longint upto = -1);
      longint ws  [$];
      st_t    cur [longint];
      bit     kept[longint];
      gc_sweep = 1;
      if (scrub_on()) `SK_ERR(("model: patrol settled while it is still on"));
      if (pp_placed()) begin
        df_patrol_skip.delete();
        df_wb_skip.delete();
        pp_settle();
        return;
      end
      foreach (sts[w]) ws.push_back(w);
      foreach (ws[i]) begin
        longint w;
        st_t    base[$];
        w = ws[i];
        base_states(w, base);
        if (visits == 0 || skip[bank_of(w)] || (upto >= 0 && w >= upto)) begin
          sts[w] = base;
          continue;
        end
        // decoder hook: a word whose every visit was flagged, at the patrol read or at both
        // reads of its write-back, is not written
        if (df_unwritten(w, visits)) begin
          kept[w] = 1;
          sts[w]  = base;
          if (base.size() == 1) cur[w] = base[0];
          else make_uncertain("the patrol met a word with several possible states");
          continue;
        end
        if (base.size() == 1) cur[w] = base[0];
        else
          foreach (base[k])
          if (classify(base[k], w) != 5'b00001)
            make_uncertain("the patrol met a word with several possible states");
        for (int k = 0; k < sts[w].size(); k++) sts[w][k] = scrub_of(sts[w][k], w);
        begin
          st_t uniq[$];
          bit  seen[string];
          for (int k = 0; k < sts[w].size(); k++) begin
            string key;
            key = $sformatf("%h", sts[w][k]);
            if (!seen.exists(key)) uniq.push_back(sts[w][k]);
            seen[key] = 1;
          end
          sts[w] = uniq;
        end
      end
      for (int v = 0; v < visits; v++) begin
        foreach (cur[w]) begin
          logic [4:0] om;
          om = classify(cur[w], w);
          // decoder hook: a flagged patrol read does nothing
          if (df_patrol_skip.exists(w) && df_patrol_skip[w] > 0) begin
            df_patrol_skip[w]--;
            continue;
          end
          if (om == 5'b00001) continue;
          event_in(make_event(cur[w], w, PORTS + 1, om), cycle + 4);
          if (om == 5'b10000 || om == OM_ANY) continue;
          // a write-back whose two reads were flagged writes nothing
          if (df_wb_skip.exists(w) && df_wb_skip[w] > 0) begin
            df_wb_skip[w]--;
            continue;
          end
          event_in(make_event(cur[w], w, PORTS, om), cycle + 4);
          cur[w] = scrub_of(cur[w], w);
        end
      end
      df_patrol_skip.delete();
      df_wb_skip.delete();
      scrub_live      = 0;
      scrub_unsettled = 0;
    endfunction

    // the patrol's visits of w wrote nothing, each flagged at its read or at both write-back reads
    function automatic bit df_unwritten(input longint w, input int visits);
      int ps;
      int ws;
      ps = df_patrol_skip.exists(w) ? df_patrol_skip[w] : 0;
      ws = df_wb_skip.exists(w) ? df_wb_skip[w] : 0;
      if (ps == 0 && ws == 0) return 0;
      for (int v = 0; v < visits; v++) begin
        if (ps > 0) ps--;
        else if (ws > 0) ws--;
        else return 0;
      end
      return 1;
    endfunction

    // states of bank b's words with no pending write applied
    function automatic void bank_bases(input longint w, output st_t base[$]);
      longint lo[4];
      base.delete();
      for (int q = 0; q < 4; q++) begin
        lo[q] = sts[w][0].pre[q];
        for (int i = 0; i < sts[w].size(); i++) if (sts[w][i].pre[q] < lo[q]) lo[q] = sts[w][i].pre[q];
      end
      for (int i = 0; i < sts[w].size(); i++) begin
        bit ok;
        ok = 1;
        for (int q = 0; q < 4; q++) if (sts[w][i].pre[q] != lo[q]) ok = 0;
        if (ok) base.push_back(sts[w][i]);
      end
    endfunction

    // exit scrub pass of bank b done (fill: zero fill); writes waiting for the bank apply after it
    function automatic void bank_pass(input int b, input bit fill, input longint slack = 4);
      longint ws[$];
      gc_sweep = 1;
      foreach (sts[w]) if (bank_of(w) == b) ws.push_back(w);
      foreach (ws[i]) begin
        longint w;
        st_t    base[$];
        st_t    nb;
        w = ws[i];
        bank_bases(w, base);
        // a zero fill writes the same word whatever the row held, so only a scrub pass needs one
        if (base.size() != 1 && !fill) begin
          make_uncertain("an exit pass over a word with several possible states");
          continue;
        end
        if (fill) begin
          nb = default_state(w);
          nb.pre = base[0].pre;
        end else begin
          logic [4:0] om;
          om = classify(base[0], w);
          // injection hook: the pass's decode and write-back in their cycles, where the monitor
          // gives them; a write-back follows a corrected, uncorrectable or address-error word
          if (om != 5'b00001 && !(((om & 5'b10001) == 0 || om == 5'b10000) &&
                                  ep_defer(w, make_event(base[0], w, PORTS + 1, om), om != 5'b10000,
                                           base[0])))
            event_in(make_event(base[0], w, PORTS + 1, om), cycle + slack);
          nb = scrub_of(base[0], w);
        end
        sts[w].delete();
        sts[w].push_back(nb);
        expand(w);
      end
    endfunction

    function automatic logic [DATA_W-1:0] value_of(input longint w);
      touch(w);
      return sts[w][0].val;
    endfunction

  endclass

  sk_model_core core = new();

  function automatic int bank_of(input longint w);
    return core.bank_of(w);
  endfunction

  function automatic int row_of(input longint w);
    return core.row_of(w);
  endfunction

  function automatic logic [M_FOLD_W-1:0] fold_of(input longint w);
    return core.fold_of(w);
  endfunction

  function automatic longint word_at(input int bank, input int row);
    return core.word_at(bank, row);
  endfunction

  function automatic logic [31:0] burst_banks(input longint start, input int len, input int size,
                                              input int burst);
    return core.burst_banks(start, len, size, burst);
  endfunction

  function automatic int col_of(input int i);
    return core.col_of(i);
  endfunction

  function automatic logic [M_STORED_W-1:0] poison_pat();
    return core.poison_pat();
  endfunction

  function automatic void touch(input longint w);
    core.touch(w);
  endfunction

  function automatic longint key_of(input longint w, input int p);
    return core.key_of(w, p);
  endfunction

  function automatic logic [M_STORED_W-1:0] err_of(input st_t s);
    return core.err_of(s);
  endfunction

  function automatic logic [4:0] classify(input st_t s, input longint w);
    return core.classify(s, w);
  endfunction

  function automatic logic [4:0] classify_err(input logic [M_STORED_W-1:0] flips, input bit poison,
                                              input logic [M_FOLD_W-1:0] ferr);
    return core.classify_err(flips, poison, ferr);
  endfunction

  function automatic void expand(input longint w);
    core.expand(w);
  endfunction

  function automatic void gc(input longint w);
    core.gc(w);
  endfunction

  function automatic void gc_all();
    core.gc_all();
  endfunction

  function automatic void make_uncertain(input string why);
    core.make_uncertain(why);
  endfunction

  function automatic void event_in(input ev_t e, input longint due, input longint lo = -1);
    core.event_in(e, due, lo);
  endfunction

  function automatic ev_t make_event(input st_t s, input longint w, input int source,
                                     input logic [4:0] om);
    return core.make_event(s, w, source, om);
  endfunction

  function automatic bit in_cube(input longint a);
    return core.in_cube(a);
  endfunction

  function automatic void w_beat(input int p, input logic [DATA_W-1:0] d,
                                 input logic [STRB_W-1:0] s, input bit last);
    core.w_beat(p, d, s, last);
  endfunction

  function automatic void b_resp(input int p, input int id, input logic [1:0] resp);
    core.b_resp(p, id, resp);
  endfunction

  function automatic void rmw_event_early(input int id, input longint at);
    core.rmw_event_early(id, at);
  endfunction

  function automatic void r_beat(input int p, input int id, input logic [DATA_W-1:0] d,
                                 input logic [1:0] resp, input bit last, input bit poison);
    core.r_beat(p, id, d, resp, last, poison);
  endfunction

  function automatic void reset_all();
    core.reset_all();
  endfunction

  function automatic void self_check();
    core.self_check();
  endfunction

  function automatic bit quiet();
    return core.quiet();
  endfunction

  function automatic logic [31:0] strobed(input logic [31:0] old, input logic [31:0] data,
                                          input logic [3:0] strb);
    return core.strobed(old, data, strb);
  endfunction

  function automatic void apb_xfer();
    core.apb_xfer();
  endfunction

  function automatic void check_ue_sum(input int ue, input int ad);
    core.check_ue_sum(ue, ad);
  endfunction

  function automatic void check_alarms();
    core.check_alarms();
  endfunction

  function automatic bit word_quiet(input longint w);
    return core.word_quiet(w);
  endfunction

  function automatic void flip_stored(input longint w, input int i);
    core.flip_stored(w, i);
  endfunction

  function automatic bit word_clean(input longint w);
    return core.word_clean(w);
  endfunction

  function automatic void copy_stored(input longint src, input longint dst);
    core.copy_stored(src, dst);
  endfunction

  function automatic logic [M_STORED_W-1:0] stored_of(input longint w);
    return core.stored_of(w);
  endfunction

  function automatic void patrol_settle(input int visits, input logic [31:0] skip = 0,
                                       input longint upto = -1);
    core.patrol_settle(visits, skip, upto);
  endfunction

  function automatic void bank_pass(input int b, input bit fill, input longint slack = 4);
    core.bank_pass(b, fill, slack);
  endfunction

  function automatic logic [DATA_W-1:0] value_of(input longint w);
    return core.value_of(w);
  endfunction

endmodule
