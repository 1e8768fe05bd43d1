module sk_ecc_order_chk #(
    parameter DATA_W = 256,
    parameter ECC_T  = 2,
    parameter GF_M   = 9,
    parameter BANKS  = 16,
    parameter ROWS   = 33554432 / (BANKS * DATA_W),
    parameter PORTS  = 4,
    parameter ID_W   = 6,
    parameter ADDR_W = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [PORTS-1:0] s_axi_awvalid,
    input logic [PORTS-1:0] s_axi_awready,
    input logic [PORTS*ID_W-1:0] s_axi_awid,
    input logic [PORTS*ADDR_W-1:0] s_axi_awaddr,
    input logic [PORTS*8-1:0] s_axi_awlen,
    input logic [PORTS*3-1:0] s_axi_awsize,
    input logic [PORTS*2-1:0] s_axi_awburst,
    input logic [PORTS-1:0] s_axi_wvalid,
    input logic [PORTS-1:0] s_axi_wready,
    input logic [PORTS*DATA_W-1:0] s_axi_wdata,
    input logic [PORTS*DATA_W/8-1:0] s_axi_wstrb,
    input logic [PORTS-1:0] s_axi_wlast,
    input logic [PORTS-1:0] s_axi_bvalid,
    input logic [PORTS-1:0] s_axi_bready,
    input logic [PORTS*ID_W-1:0] s_axi_bid,
    input logic [PORTS*2-1:0] s_axi_bresp,
    input logic [PORTS-1:0] s_axi_arvalid,
    input logic [PORTS-1:0] s_axi_arready,
    input logic [PORTS*ID_W-1:0] s_axi_arid,
    input logic [PORTS*ADDR_W-1:0] s_axi_araddr,
    input logic [PORTS*8-1:0] s_axi_arlen,
    input logic [PORTS*3-1:0] s_axi_arsize,
    input logic [PORTS*2-1:0] s_axi_arburst,
    input logic [PORTS-1:0] s_axi_rvalid,
    input logic [PORTS-1:0] s_axi_rready,
    input logic [PORTS*ID_W-1:0] s_axi_rid,
    input logic [PORTS*DATA_W-1:0] s_axi_rdata,
    input logic [PORTS*2-1:0] s_axi_rresp,
    input logic [PORTS-1:0] s_axi_rlast,
    input logic [PORTS-1:0] s_axi_rpoison,
    input logic [BANKS-1:0] q_acceptn,
    input logic [BANKS-1:0] fill_start,
    input logic ij_unlocked
);

  `include "sk_params.vh"

  // one burst: its beats' byte addresses, and for a write the bytes its strobes wrote, for a
  // read the value each byte had at the last B before the read's AR, or that it may change
  typedef struct {
    int unsigned id;
    int unsigned beats;
    int unsigned size;
    int unsigned done;
    longint unsigned aw_mark;
    longint unsigned ar_cycle;
    longint unsigned addr[$];
    longint unsigned span[$];
    longint unsigned wbyte[$];
    byte unsigned wval[$];
    int unsigned beat_first[$];
    bit known[$];
    bit busy[$];
    bit [255:0] expect_set[$];
  } burst_t;

  burst_t wq[PORTS][$];
  burst_t rq[PORTS][$];
  int unsigned wbeat_burst[PORTS];
  // writes to one byte that overlap in time may land in either order, so a byte holds the set
  // of values that the writes of its last busy period can have left
  bit [255:0] period_set[longint unsigned];
  bit period_bad[longint unsigned];
  bit inj_seen;
  bit [255:0] visible[longint unsigned];
  int unsigned in_flight[longint unsigned];
  // each aw takes the next number and every byte keeps the number of the last aw over it, so a
  // read beat finds a write accepted after its ar without a search of the reads in flight
  longint unsigned aw_count;
  longint unsigned aw_last[longint unsigned];
  // A read accepted before QACCEPTn of its bank falls is performed before the retention. One
  // accepted from the fall on waits for the exit, so a zero fill comes between its AR and its data.
  longint unsigned now;
  longint unsigned gated_since[BANKS];
  logic [BANKS-1:0] acceptn_q;

  logic chk_stale;
  logic chk_lost;
  logic [PORTS-1:0] chk_stale_port;
  logic [PORTS-1:0] chk_lost_port;

  // byte address of beat n of a burst
  function automatic longint unsigned chk_beat_addr(input longint unsigned start, input int len,
                                                    input int size, input int burst, input int n);
    longint unsigned bytes;
    longint unsigned aligned;
    longint unsigned wrap;
    longint unsigned lower;
    bytes = 64'd1 << size;
    aligned = start & ~(bytes - 1);
    if (burst == BURST_FIXED) return start;
    if (burst == BURST_WRAP) begin
      wrap = bytes * (len + 1);
      lower = start & ~(wrap - 1);
      return lower + ((start - lower + n * bytes) % wrap);
    end
    return (n == 0) ? start : aligned + n * bytes;
  endfunction

  // bank of a byte address: the XOR of the word address cut into bank-wide fields
  function automatic int chk_bank_of(input longint unsigned a);
    longint unsigned w;
    int b;
    w = a >> BYTE_OFF_W;
    b = 0;
    for (int k = 0; k < WORD_W; k += BANK_W) b = b ^ int'((w >> k) & (BANKS - 1));
    return b;
  endfunction

  // bytes a beat covers: its lanes within the transfer size
  function automatic void chk_beat_bytes(input longint unsigned beat_addr, input int size,
                                         ref longint unsigned bytes_out[$]);
    longint unsigned bytes;
    longint unsigned base;
    bytes = 64'd1 << size;
    base  = beat_addr & ~(bytes - 1);
    for (longint unsigned a = beat_addr; a < base + bytes; a++) bytes_out.push_back(a);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < PORTS; p++) begin
        wq[p].delete();
        rq[p].delete();
        wbeat_burst[p] = 0;
      end
      visible.delete();
      in_flight.delete();
      aw_last.delete();
      aw_count = 0;
      period_set.delete();
      period_bad.delete();
      inj_seen = 1'b0;
      now = 0;
      for (int b = 0; b < BANKS; b++) gated_since[b] = 0;
      acceptn_q = '0;
      chk_stale_port <= '0;
      chk_lost_port  <= '0;
    end else begin
      automatic logic [PORTS-1:0] stale = '0;
      automatic logic [PORTS-1:0] lost = '0;
      now++;
      for (int b = 0; b < BANKS; b++) if (acceptn_q[b] && !q_acceptn[b]) gated_since[b] = now;
      acceptn_q = q_acceptn;
      // a read accepted in the cycle of a b is not after it, so reads are taken first
      for (int p = 0; p < PORTS; p++) begin
        // ar: each byte's expected value is the last visible one, if no write to it is in flight
        if (s_axi_arvalid[p] && s_axi_arready[p]) begin
          automatic burst_t r;
          r.id = s_axi_arid[p*ID_W+:ID_W];
          r.beats = s_axi_arlen[p*8+:8] + 1;
          r.done = 0;
          r.aw_mark = aw_count;
          r.ar_cycle = now;
          for (int n = 0; n < r.beats; n++) begin
            automatic longint unsigned a = chk_beat_addr(s_axi_araddr[p*ADDR_W+:ADDR_W],
                                                         s_axi_arlen[p*8+:8],
                                                         s_axi_arsize[p*3+:3],
                                                         s_axi_arburst[p*2+:2], n);
            automatic longint unsigned span[$];
            r.addr.push_back(a);
            r.beat_first.push_back(r.wbyte.size());
            chk_beat_bytes(a, s_axi_arsize[p*3+:3], span);
            foreach (span[k]) begin
              automatic bit busy = in_flight.exists(span[k]) && in_flight[span[k]] != 0;
              r.wbyte.push_back(span[k]);
              r.busy.push_back(busy);
              r.known.push_back(visible.exists(span[k]) && !busy);
              r.expect_set.push_back(visible.exists(span[k]) ? visible[span[k]] : '0);
            end
          end
          rq[p].push_back(r);
        end

      end

      for (int p = 0; p < PORTS; p++) begin
        // aw: every byte the burst may write is in flight until its b
        if (s_axi_awvalid[p] && s_axi_awready[p]) begin
          automatic burst_t w;
          automatic longint unsigned span[$];
          w.id = s_axi_awid[p*ID_W+:ID_W];
          w.beats = s_axi_awlen[p*8+:8] + 1;
          w.size = s_axi_awsize[p*3+:3];
          w.done = 0;
          for (int n = 0; n < w.beats; n++) begin
            automatic longint unsigned a = chk_beat_addr(s_axi_awaddr[p*ADDR_W+:ADDR_W],
                                                         s_axi_awlen[p*8+:8],
                                                         s_axi_awsize[p*3+:3],
                                                         s_axi_awburst[p*2+:2], n);
            w.addr.push_back(a);
            chk_beat_bytes(a, s_axi_awsize[p*3+:3], span);
          end
          w.span = span;
          // a read that still waits for these bytes may see either value
          aw_count++;
          foreach (span[k]) begin
            in_flight[span[k]] = in_flight.exists(span[k]) ? in_flight[span[k]] + 1 : 1;
            aw_last[span[k]] = aw_count;
          end
          wq[p].push_back(w);
        end

        // w beats go to the bursts in aw order
        if (s_axi_wvalid[p] && s_axi_wready[p] && wbeat_burst[p] < wq[p].size()) begin
          automatic int unsigned b = wbeat_burst[p];
          automatic int unsigned n = wq[p][b].done;
          // beats past the burst's length are dropped, and WLAST ends the burst
          if (n < wq[p][b].beats) begin
            automatic longint unsigned lane_base = wq[p][b].addr[n] & ~longint'(STRB_W - 1);
            automatic longint unsigned active[$];
            // strobes outside the beat's active lanes are ignored
            chk_beat_bytes(wq[p][b].addr[n], wq[p][b].size, active);
            for (int k = 0; k < active.size(); k++) begin
              automatic int lane = int'(active[k] - lane_base);
              if (s_axi_wstrb[p*STRB_W+lane]) begin
                wq[p][b].wbyte.push_back(active[k]);
                wq[p][b].wval.push_back(s_axi_wdata[p*DATA_W+lane*8+:8]);
              end
            end
            wq[p][b].done++;
          end
          if (s_axi_wlast[p]) wbeat_burst[p]++;
        end

        // b: the oldest burst of the id becomes visible, unless it was refused
        if (s_axi_bvalid[p] && s_axi_bready[p]) begin
          automatic int hit = -1;
          for (int i = 0; i < wq[p].size(); i++) begin
            if (hit < 0 && wq[p][i].id == s_axi_bid[p*ID_W+:ID_W]) hit = i;
          end
          if (hit < 0 || hit >= int'(wbeat_burst[p])) begin
            lost[p] = 1'b1;
          end else begin
            // a refused write may still have written some of its words
            for (int k = 0; k < wq[p][hit].wbyte.size(); k++) begin
              automatic longint unsigned x = wq[p][hit].wbyte[k];
              if (s_axi_bresp[p*2+:2] == RESP_OKAY || s_axi_bresp[p*2+:2] == RESP_EXOKAY) begin
                if (!period_set.exists(x)) period_set[x] = '0;
                period_set[x][wq[p][hit].wval[k]] = 1'b1;
              end else begin
                period_bad[x] = 1'b1;
              end
            end
            // the busy period of a byte ends with its last write in flight
            for (int k = 0; k < wq[p][hit].span.size(); k++) begin
              automatic longint unsigned x = wq[p][hit].span[k];
              in_flight[x]--;
              if (in_flight[x] == 0 && period_bad.exists(x)) begin
                visible.delete(x);
                period_set.delete(x);
                period_bad.delete(x);
              end else if (in_flight[x] == 0 && period_set.exists(x)) begin
                visible[x] = period_set[x];
                period_set.delete(x);
              end
              if (in_flight[x] == 0) in_flight.delete(x);
            end
            wq[p].delete(hit);
            wbeat_burst[p]--;
          end
        end
      end

      // once injection is unlocked, a write may land at a flipped address, so nothing is checked
      // from then on
      if (ij_unlocked) inj_seen = 1'b1;
      if (inj_seen) begin
        visible.delete();
        period_set.delete();
        period_bad.delete();
      end

      // A zero fill, at reset or in a retention exit, writes zero over every byte of its bank. A
      // write still in flight may land before or after it, so its bytes are open until their busy
      // period ends. A read accepted since the bank's QACCEPTn fell is served after the fill and
      // returns zero where no write was in flight at its AR.
      if (|fill_start && !inj_seen) begin
        automatic longint unsigned keys[$];
        foreach (visible[x]) if (fill_start[chk_bank_of(x)]) keys.push_back(x);
        foreach (keys[i]) begin
          visible[keys[i]] = '0;
          visible[keys[i]][0] = 1'b1;
        end
        keys.delete();
        foreach (in_flight[x]) if (fill_start[chk_bank_of(x)]) keys.push_back(x);
        foreach (keys[i]) begin
          visible.delete(keys[i]);
          period_set.delete(keys[i]);
          period_bad[keys[i]] = 1'b1;
        end
        for (int p = 0; p < PORTS; p++) begin
          for (int i = 0; i < rq[p].size(); i++) begin
            automatic int unsigned m_first = (rq[p][i].done < rq[p][i].beats) ?
                rq[p][i].beat_first[rq[p][i].done] : rq[p][i].wbyte.size();
            for (int unsigned m = m_first; m < rq[p][i].wbyte.size(); m++) begin
              automatic int b = chk_bank_of(rq[p][i].wbyte[m]);
              if (fill_start[b] && rq[p][i].ar_cycle >= gated_since[b] && !rq[p][i].busy[m]) begin
                rq[p][i].known[m] = 1'b1;
                rq[p][i].expect_set[m] = '0;
                rq[p][i].expect_set[m][0] = 1'b1;
              end
            end
          end
        end
      end

      for (int p = 0; p < PORTS; p++) begin
        // r: the beat of the oldest burst of the id
        if (s_axi_rvalid[p] && s_axi_rready[p]) begin
          automatic int hit = -1;
          for (int i = 0; i < rq[p].size(); i++) begin
            if (hit < 0 && rq[p][i].id == s_axi_rid[p*ID_W+:ID_W]) hit = i;
          end
          if (hit < 0) begin
            lost[p] = 1'b1;
          end else begin
            automatic int unsigned n = rq[p][hit].done;
            automatic longint unsigned lane_base = rq[p][hit].addr[n] & ~longint'(STRB_W - 1);
            if (s_axi_rlast[p] != (n + 1 == rq[p][hit].beats)) lost[p] = 1'b1;
            if (s_axi_rresp[p*2+:2] == RESP_OKAY && !s_axi_rpoison[p] && !inj_seen) begin
              automatic int unsigned m_end = (n + 1 < rq[p][hit].beats) ?
                  rq[p][hit].beat_first[n+1] : rq[p][hit].wbyte.size();
              for (int unsigned m = rq[p][hit].beat_first[n]; m < m_end; m++) begin
                automatic longint unsigned a = rq[p][hit].wbyte[m];
                automatic bit known = rq[p][hit].known[m] &&
                    !(aw_last.exists(a) && aw_last[a] > rq[p][hit].aw_mark);
                if (known && a >= lane_base && a < lane_base + STRB_W &&
                    !rq[p][hit].expect_set[m][s_axi_rdata[p*DATA_W+int'(a-lane_base)*8+:8]])
                  stale[p] = 1'b1;
              end
            end
            rq[p][hit].done++;
            if (rq[p][hit].done == rq[p][hit].beats) rq[p].delete(hit);
          end
        end
      end
      chk_stale_port <= stale;
      chk_lost_port  <= lost;
    end
  end

  assign chk_stale = |chk_stale_port;
  assign chk_lost  = |chk_lost_port;

  // a read accepted after a b returns that write or a later one, on any port
  assert property (@(posedge clk) disable iff (!rst_n) !chk_stale);

  // every r and b beat answers an outstanding burst of its id, r beats in number
  assert property (@(posedge clk) disable iff (!rst_n) !chk_lost);

endmodule

bind sk_ecc_top sk_ecc_order_chk #(
    .DATA_W(DATA_W),
    .ECC_T (ECC_T),
    .GF_M  (GF_M),
    .BANKS (BANKS),
    .ROWS  (ROWS),
    .PORTS (PORTS),
    .ID_W  (ID_W),
    .ADDR_W(ADDR_W)
) u_order_chk (
    .clk          (clk),
    .rst_n        (top_rst_n),
    .s_axi_awvalid(s_axi_awvalid),
    .s_axi_awready(s_axi_awready),
    .s_axi_awid   (s_axi_awid),
    .s_axi_awaddr (s_axi_awaddr),
    .s_axi_awlen  (s_axi_awlen),
    .s_axi_awsize (s_axi_awsize),
    .s_axi_awburst(s_axi_awburst),
    .s_axi_wvalid (s_axi_wvalid),
    .s_axi_wready (s_axi_wready),
    .s_axi_wdata  (s_axi_wdata),
    .s_axi_wstrb  (s_axi_wstrb),
    .s_axi_wlast  (s_axi_wlast),
    .s_axi_bvalid (s_axi_bvalid),
    .s_axi_bready (s_axi_bready),
    .s_axi_bid    (s_axi_bid),
    .s_axi_bresp  (s_axi_bresp),
    .s_axi_arvalid(s_axi_arvalid),
    .s_axi_arready(s_axi_arready),
    .s_axi_arid   (s_axi_arid),
    .s_axi_araddr (s_axi_araddr),
    .s_axi_arlen  (s_axi_arlen),
    .s_axi_arsize (s_axi_arsize),
    .s_axi_arburst(s_axi_arburst),
    .s_axi_rvalid (s_axi_rvalid),
    .s_axi_rready (s_axi_rready),
    .s_axi_rid    (s_axi_rid),
    .s_axi_rdata  (s_axi_rdata),
    .s_axi_rresp  (s_axi_rresp),
    .s_axi_rlast  (s_axi_rlast),
    .s_axi_rpoison(s_axi_rpoison),
    .q_acceptn    (q_acceptn),
    .fill_start   (fill_start),
    .ij_unlocked  (ij_unlocked)
);
