`include "sk_tb_defs.svh"
module sk_axi_mst_bfm #(
    parameter int DATA_W = 256,
    parameter int ID_W   = 6,
    parameter int ADDR_W = 32,
    parameter int PORT   = 0
) (
    input  logic                clk,
    input  logic                rst_n,
    output logic                awvalid,
    input  logic                awready,
    output logic [    ID_W-1:0] awid,
    output logic [  ADDR_W-1:0] awaddr,
    output logic [         7:0] awlen,
    output logic [         2:0] awsize,
    output logic [         1:0] awburst,
    output logic                awlock,
    output logic                wvalid,
    input  logic                wready,
    output logic [  DATA_W-1:0] wdata,
    output logic [DATA_W/8-1:0] wstrb,
    output logic                wlast,
    input  logic                bvalid,
    output logic                bready,
    input  logic [    ID_W-1:0] bid,
    input  logic [         1:0] bresp,
    output logic                arvalid,
    input  logic                arready,
    output logic [    ID_W-1:0] arid,
    output logic [  ADDR_W-1:0] araddr,
    output logic [         7:0] arlen,
    output logic [         2:0] arsize,
    output logic [         1:0] arburst,
    output logic                arlock,
    input  logic                rvalid,
    output logic                rready,
    input  logic [    ID_W-1:0] rid,
    input  logic [  DATA_W-1:0] rdata,
    input  logic [         1:0] rresp,
    input  logic                rlast,
    input  logic                rpoison
);

  localparam int STRB_W = DATA_W / 8;

  `include "sk_axi_beats.svh"

  typedef struct packed {
    logic [ID_W-1:0]   id;
    logic [ADDR_W-1:0] addr;
    logic [7:0]        len;
    logic [2:0]        size;
    logic [1:0]        burst;
    logic              lock;
  } ax_t;

  typedef struct packed {
    logic [DATA_W-1:0] data;
    logic [STRB_W-1:0] strb;
    logic              last;
  } w_t;

  // request queues
  ax_t aw_q[$];
  ax_t ar_q[$];
  w_t  w_q[$];

  // knobs, percent
  int  valid_pct  = 100;
  int  rready_pct = 100;
  int  bready_pct = 100;

  // progress
  int  aw_done;
  int  w_done;
  int  ar_done;
  int  b_done;
  int  r_done;
  int  rlast_done;
  int  aw_pushed;
  int  ar_pushed;

  // burst with a complete w sequence, last beat marked at wlast_at (-1 by length)
  task automatic write(input int id, input longint addr, input int len, input int size,
                       input int burst, input bit lock, input logic [DATA_W-1:0] data[$],
                       input logic [STRB_W-1:0] strb[$], input int wlast_at = -1);
    ax_t a;
    w_t  w;
    int  nbeats;
    a.id    = id;
    a.addr  = addr;
    a.len   = len;
    a.size  = size;
    a.burst = burst;
    a.lock  = lock;
    aw_q.push_back(a);
    aw_pushed++;
    nbeats = data.size();
    for (int n = 0; n < nbeats; n++) begin
      w.data = data[n];
      w.strb = strb[n];
      w.last = (wlast_at < 0) ? (n == nbeats - 1) : (n == wlast_at);
      w_q.push_back(w);
    end
  endtask

  task automatic read(input int id, input longint addr, input int len, input int size,
                      input int burst, input bit lock);
    ax_t a;
    a.id    = id;
    a.addr  = addr;
    a.len   = len;
    a.size  = size;
    a.burst = burst;
    a.lock  = lock;
    ar_q.push_back(a);
    ar_pushed++;
  endtask

  function automatic bit idle();
    return aw_q.size() == 0 && w_q.size() == 0 && ar_q.size() == 0 && !awvalid && !wvalid
        && !arvalid && b_done == aw_done && rlast_done == ar_done;
  endfunction

  task automatic wait_idle(input int limit = 200000);
    int n;
    n = 0;
    while (!idle() && n < limit) begin
      @(posedge clk);
      n++;
    end
    if (!idle())
      `SK_ERR(("axi port %0d: not idle after %0d cycles (b %0d/%0d, rlast %0d/%0d, w left %0d)",
             PORT, limit, b_done, aw_done, rlast_done, ar_done, w_q.size()));
  endtask

  function automatic void flush();
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    aw_done    = 0;
    w_done     = 0;
    ar_done    = 0;
    b_done     = 0;
    r_done     = 0;
    rlast_done = 0;
    aw_pushed  = 0;
    ar_pushed  = 0;
  endfunction

  // random legal burst inside [lo, hi), hi a multiple of 4 KiB or of the span
  int max_len = 255;
  int partial_pct = 0;
  int zero_strb_pct = 0;

  task automatic rand_burst(input longint lo, input longint hi, output longint addr,
                            output int len, output int size, output int burst);
    longint nbytes;
    longint span;
    longint base;
    int     tries;
    burst = $urandom_range(2);
    size  = $urandom_range($clog2(STRB_W));
    nbytes = axb_bytes(size);
    tries = 0;
    do begin
      tries++;
      case (burst)
        0: len = $urandom_range((max_len < 15) ? max_len : 15);
        1: len = $urandom_range(max_len);
        default: begin
          int k;
          k   = $urandom_range(3);
          len = (2 << k) - 1;
        end
      endcase
      span = nbytes * (len + 1);
      if (span > hi - lo) continue;
      addr = lo + ($urandom() % ((hi - lo) / nbytes)) * nbytes;
      if (burst == 1 && $urandom_range(3) == 0) addr = addr + $urandom_range(nbytes - 1);
      if (burst == 2) begin
        base = (addr / span) * span;
        if (base < lo || base + span > hi) continue;
      end else if (burst == 1) begin
        base = (addr / nbytes) * nbytes;
        if (base + span > hi) continue;
        if ((addr / 4096) != ((base + span - 1) / 4096)) continue;
      end else begin
        if (addr + nbytes > hi) continue;
      end
      return;
    end while (tries < 1000);
    burst = 1;
    len   = 0;
    size  = 0;
    addr  = lo;
  endtask

  task automatic rand_write(input int id, input longint lo, input longint hi);
    longint addr;
    int len, size, burst;
    logic [DATA_W-1:0] data[$];
    logic [STRB_W-1:0] strb[$];
    rand_burst(lo, hi, addr, len, size, burst);
    for (int n = 0; n <= len; n++) begin
      logic [DATA_W-1:0] d;
      logic [STRB_W-1:0] s;
      for (int k = 0; k < DATA_W; k += 32) d[k+:32] = $urandom();
      s = axb_lanes(addr, len, size, burst, n);
      if (chance(partial_pct)) begin
        for (int k = 0; k < STRB_W; k++) if ($urandom_range(1) == 0) s[k] = 1'b0;
      end
      if (chance(zero_strb_pct)) s = '0;
      data.push_back(d);
      strb.push_back(s);
    end
    write(id, addr, len, size, burst, $urandom_range(7) == 0, data, strb);
  endtask

  task automatic rand_read(input int id, input longint lo, input longint hi);
    longint addr;
    int len, size, burst;
    rand_burst(lo, hi, addr, len, size, burst);
    read(id, addr, len, size, burst, $urandom_range(7) == 0);
  endtask

  function automatic bit chance(input int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // drivers
  initial begin
    awvalid = 1'b0;
    wvalid  = 1'b0;
    arvalid = 1'b0;
    rready  = 1'b0;
    bready  = 1'b0;
    {awid, awaddr, awlen, awsize, awburst, awlock} = '0;
    {arid, araddr, arlen, arsize, arburst, arlock} = '0;
    {wdata, wstrb, wlast} = '0;
    flush();
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      rready  <= 1'b0;
      bready  <= 1'b0;
      flush();
    end else begin
      // no response without a request
      if (bvalid && bready && b_done >= aw_done)
        `SK_ERR(("axi port %0d: b without an accepted aw", PORT));
      if (rvalid && rready && rlast && rlast_done >= ar_done)
        `SK_ERR(("axi port %0d: rlast without an accepted ar", PORT));

      // aw
      if (awvalid && awready) aw_done++;
      if (!awvalid || awready) begin
        if (aw_q.size() != 0 && chance(valid_pct)) begin
          ax_t a;
          a = aw_q.pop_front();
          awvalid <= 1'b1;
          {awid, awaddr, awlen, awsize, awburst, awlock} <= a;
        end else begin
          awvalid <= 1'b0;
        end
      end

      // w
      if (wvalid && wready) w_done++;
      if (!wvalid || wready) begin
        if (w_q.size() != 0 && chance(valid_pct)) begin
          w_t w;
          w = w_q.pop_front();
          wvalid <= 1'b1;
          {wdata, wstrb, wlast} <= w;
        end else begin
          wvalid <= 1'b0;
        end
      end

      // ar
      if (arvalid && arready) ar_done++;
      if (!arvalid || arready) begin
        if (ar_q.size() != 0 && chance(valid_pct)) begin
          ax_t a;
          a = ar_q.pop_front();
          arvalid <= 1'b1;
          {arid, araddr, arlen, arsize, arburst, arlock} <= a;
        end else begin
          arvalid <= 1'b0;
        end
      end

      // responses
      if (bvalid && bready) b_done++;
      if (rvalid && rready) begin
        r_done++;
        if (rlast) rlast_done++;
      end
      rready <= chance(rready_pct);
      bready <= chance(bready_pct);
    end
  end

  // handshake rules, master side
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid && !awready |=> awvalid && $stable({awid, awaddr, awlen, awsize, awburst, awlock}))
  else `SK_ERR(("axi port %0d: aw dropped or changed before awready", PORT));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wvalid && !wready |=> wvalid && $stable({wdata, wstrb, wlast}))
  else `SK_ERR(("axi port %0d: w dropped or changed before wready", PORT));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid && !arready |=> arvalid && $stable({arid, araddr, arlen, arsize, arburst, arlock}))
  else `SK_ERR(("axi port %0d: ar dropped or changed before arready", PORT));

  // handshake rules, slave side
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    bvalid && !bready |=> bvalid && $stable({bid, bresp}))
  else `SK_ERR(("axi port %0d: b dropped or changed before bready", PORT));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid && !rready |=> rvalid && $stable({rid, rdata, rresp, rlast, rpoison}))
  else `SK_ERR(("axi port %0d: r dropped or changed before rready", PORT));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({awready, wready, arready, bvalid, rvalid}))
  else `SK_ERR(("axi port %0d: unknown ready or valid", PORT));
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !$isunknown({bid, bresp}))
  else `SK_ERR(("axi port %0d: unknown b payload", PORT));
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    rvalid |-> !$isunknown({rid, rresp, rlast, rpoison}))
  else `SK_ERR(("axi port %0d: unknown r payload", PORT));

  // every ready and valid low while in reset
  always @(posedge clk) begin
    if (!rst_n && (awready !== 1'b0 || wready !== 1'b0 || arready !== 1'b0 ||
                   bvalid !== 1'b0 || rvalid !== 1'b0))
      `SK_ERR(("axi port %0d: ready or valid not low in reset", PORT));
  end

endmodule
