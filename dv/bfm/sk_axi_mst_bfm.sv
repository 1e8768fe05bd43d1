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

  // requests, counters and knobs live in tb arrays indexed by port, so a test can reach
  // any port with a run-time index
  function automatic void flush();
    tb.q_aw[PORT].delete();
    tb.q_ar[PORT].delete();
    tb.q_w[PORT].delete();
    tb.c_aw_done[PORT]    = 0;
    tb.c_w_done[PORT]     = 0;
    tb.c_ar_done[PORT]    = 0;
    tb.c_b_done[PORT]     = 0;
    tb.c_r_done[PORT]     = 0;
    tb.c_rlast_done[PORT] = 0;
    tb.c_aw_pushed[PORT]  = 0;
    tb.c_ar_pushed[PORT]  = 0;
  endfunction

  function automatic bit chance(input int pct);
    return ($urandom_range(99) < pct);
  endfunction

  // drivers
  initial begin
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    rready = 1'b0;
    bready = 1'b0;
    {awid, awaddr, awlen, awsize, awburst, awlock} = '0;
    {arid, araddr, arlen, arsize, arburst, arlock} = '0;
    {wdata, wstrb, wlast} = '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awvalid <= 1'b0;
      wvalid  <= 1'b0;
      arvalid <= 1'b0;
      rready  <= 1'b0;
      bready  <= 1'b0;
      flush();
    end else if (tb.armed) begin
      // no response without a request
      if (bvalid && bready && tb.c_b_done[PORT] >= tb.c_aw_done[PORT])
        `SK_ERR(("axi port %0d: b without an accepted aw", PORT));
      if (rvalid && rready && rlast && tb.c_rlast_done[PORT] >= tb.c_ar_done[PORT])
        `SK_ERR(("axi port %0d: rlast without an accepted ar", PORT));

      // aw
      if (awvalid && awready) tb.c_aw_done[PORT]++;
      if (!awvalid || awready) begin
        if (tb.q_aw[PORT].size() != 0 && chance(tb.k_valid_pct[PORT])) begin
          awvalid <= 1'b1;
          {awid, awaddr, awlen, awsize, awburst, awlock} <= tb.q_aw[PORT].pop_front();
        end else begin
          awvalid <= 1'b0;
        end
      end

      // w
      if (wvalid && wready) tb.c_w_done[PORT]++;
      if (!wvalid || wready) begin
        if (tb.q_w[PORT].size() != 0 && chance(tb.k_valid_pct[PORT])) begin
          wvalid <= 1'b1;
          {wdata, wstrb, wlast} <= tb.q_w[PORT].pop_front();
        end else begin
          wvalid <= 1'b0;
        end
      end

      // ar
      if (arvalid && arready) tb.c_ar_done[PORT]++;
      if (!arvalid || arready) begin
        if (tb.q_ar[PORT].size() != 0 && chance(tb.k_valid_pct[PORT])) begin
          arvalid <= 1'b1;
          {arid, araddr, arlen, arsize, arburst, arlock} <= tb.q_ar[PORT].pop_front();
        end else begin
          arvalid <= 1'b0;
        end
      end

      // responses
      if (bvalid && bready) tb.c_b_done[PORT]++;
      if (rvalid && rready) begin
        tb.c_r_done[PORT]++;
        if (rlast) tb.c_rlast_done[PORT]++;
      end
      rready <= chance(tb.k_rready_pct[PORT]);
      bready <= chance(tb.k_bready_pct[PORT]);
    end
  end

  // handshake rules, master side
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock}
  ))
  else `SK_ERR(("axi port %0d: aw dropped or changed before awready", PORT));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else `SK_ERR(("axi port %0d: w dropped or changed before wready", PORT));
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock}
  ))
  else `SK_ERR(("axi port %0d: ar dropped or changed before arready", PORT));

  // handshake rules, slave side
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid && !bready |=> bvalid && $stable(
      {bid, bresp}
  ))
  else `SK_ERR(("axi port %0d: b dropped or changed before bready", PORT));
  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid && !rready |=> rvalid && $stable(
      {rid, rdata, rresp, rlast, rpoison}
  ))
  else `SK_ERR(("axi port %0d: r dropped or changed before rready", PORT));
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {awready, wready, arready, bvalid, rvalid}
  ))
  else `SK_ERR(("axi port %0d: unknown ready or valid", PORT));
  a_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) bvalid |-> !$isunknown({bid, bresp}))
  else `SK_ERR(("axi port %0d: unknown b payload", PORT));
  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) rvalid |-> !$isunknown(
      {rid, rresp, rlast, rpoison}
  ))
  else `SK_ERR(("axi port %0d: unknown r payload", PORT));

  // every ready and valid low while in reset
  always @(posedge clk) begin
    if (tb.armed && !rst_n && (awready !== 1'b0 || wready !== 1'b0 || arready !== 1'b0 ||
                   bvalid !== 1'b0 || rvalid !== 1'b0))
      `SK_ERR(("axi port %0d: ready or valid not low in reset", PORT));
  end

endmodule
