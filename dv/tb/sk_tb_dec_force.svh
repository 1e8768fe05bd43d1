// decoder copy faults forced from the testbench, included in tb

localparam int DF_LANES = PORTS + 2;
localparam int DF_LANE_RMW = PORTS;
localparam int DF_LANE_SCRUB = PORTS + 1;
// slow exit of a decoder copy after its input, the specification's DEC_LAT
localparam int DF_DEC_LAT = 8;
localparam int DF_PRIMARY = 0;
localparam int DF_CHECKER = 1;

// nets of a copy that a test can force
localparam int DF_NONE = 0;
localparam int DF_IN_VALID = 1;
localparam int DF_FAST_VALID = 2;
localparam int DF_FAST_DATA = 3;
localparam int DF_SLOW_VALID = 4;
localparam int DF_STATUS = 5;
localparam int DF_DATA = 6;
localparam int DF_COUNT = 7;
localparam int DF_ROOTS = 8;
localparam int DF_SYNDROME = 9;

// held nets: df_net[l][k] of copy k in lane l at df_level[l][k], applied at each df_go
int   df_net       [DF_LANES] [2];
bit   df_level     [DF_LANES] [2];
event df_go;
// one access: net df_once[l][k] disturbed for the next access entering lane l
int   df_once      [DF_LANES] [2];
int   df_once_done [DF_LANES] [2];
// values of a one-access force, taken from the other copy at the falling edge
logic [2:0] df_v_status [DF_LANES] [2];
logic [1:0] df_v_count  [DF_LANES] [2];
logic       df_v_bit    [DF_LANES] [2];

// B and R responses seen at each port, for the tests' own checks
int   df_b_okay    [PORTS];
int   df_b_slverr  [PORTS];
int   df_r_flagged [PORTS];

initial begin
  for (int l = 0; l < DF_LANES; l++) begin
    for (int k = 0; k < 2; k++) begin
      df_net[l][k] = DF_NONE;
      df_level[l][k] = 1'b0;
      df_once[l][k] = DF_NONE;
      df_once_done[l][k] = 0;
    end
  end
  for (int p = 0; p < PORTS; p++) begin
    df_b_okay[p] = 0;
    df_b_slverr[p] = 0;
    df_r_flagged[p] = 0;
  end
end

always @(posedge clk) begin
  for (int p = 0; p < PORTS; p++) begin
    if (s_axi_bvalid[p] === 1'b1 && s_axi_bready[p] === 1'b1) begin
      if (s_axi_bresp[p*2+:2] === 2'b00) df_b_okay[p]++;
      if (s_axi_bresp[p*2+:2] === 2'b10) df_b_slverr[p]++;
    end
    if (s_axi_rvalid[p] === 1'b1 && s_axi_rready[p] === 1'b1 && s_axi_rresp[p*2+:2] === 2'b10 &&
        s_axi_rpoison[p] === 1'b1)
      df_r_flagged[p]++;
  end
end

`ifndef SK_NETLIST
// A held net stays forced until the next df_go. The one-access forces act from the falling edge
// in the cycle of the copy's output to the next falling edge, so the comparison samples the forced
// value at exactly one rising edge. The forced output nets return to their drivers on release.
// The value is taken from the other copy into a variable first, since a force of each copy from
// the other is a combinational loop to Verilator.
`define SK_DF_COPY(COPY, OTHER, K) \
  always @(df_go) begin \
    release u_dut.g_lane[l].COPY.dec_in_valid; \
    release u_dut.g_lane[l].COPY.dec_fast_valid; \
    release u_dut.g_lane[l].COPY.dec_out_valid; \
    case (df_net[l][K]) \
      DF_IN_VALID: force u_dut.g_lane[l].COPY.dec_in_valid = df_level[l][K]; \
      DF_FAST_VALID: force u_dut.g_lane[l].COPY.dec_fast_valid = df_level[l][K]; \
      DF_SLOW_VALID: force u_dut.g_lane[l].COPY.dec_out_valid = df_level[l][K]; \
      default: ; \
    endcase \
  end \
  initial begin \
    forever begin \
      int net; \
      wait (df_once[l][K] != DF_NONE); \
      net = df_once[l][K]; \
      @(negedge clk iff u_dut.g_lane[l].OTHER.dec_in_valid === 1'b1); \
      repeat ((net == DF_FAST_VALID || net == DF_FAST_DATA) ? 1 : DF_DEC_LAT) @(negedge clk); \
      if ((net == DF_FAST_VALID || net == DF_FAST_DATA) ? \
              u_dut.g_lane[l].COPY.dec_fast_valid !== 1'b1 : \
              u_dut.g_lane[l].COPY.dec_out_valid !== 1'b1) begin \
        `SK_ERR(("tb: lane %0d copy %0d: no %s output for the marked access, net %0d not forced", \
                 l, K, (net == DF_FAST_VALID || net == DF_FAST_DATA) ? "fast" : "slow", net)); \
      end else begin \
        case (net) \
          DF_FAST_DATA: df_v_bit[l][K] = ~u_dut.g_lane[l].OTHER.dec_fast_data[0]; \
          DF_STATUS: df_v_status[l][K] = u_dut.g_lane[l].OTHER.dec_out_status ^ 3'b001; \
          DF_DATA: df_v_bit[l][K] = ~u_dut.g_lane[l].OTHER.dec_out_data[0]; \
          DF_COUNT: df_v_count[l][K] = u_dut.g_lane[l].OTHER.dec_out_count ^ 2'b01; \
          DF_ROOTS: df_v_bit[l][K] = ~u_dut.g_lane[l].OTHER.dec_out_roots[0]; \
          DF_SYNDROME: df_v_bit[l][K] = ~u_dut.g_lane[l].OTHER.dec_out_syndrome[0]; \
          default: ; \
        endcase \
        case (net) \
          DF_FAST_VALID: force u_dut.g_lane[l].COPY.dec_fast_valid = 1'b0; \
          DF_FAST_DATA: force u_dut.g_lane[l].COPY.dec_fast_data[0] = df_v_bit[l][K]; \
          DF_SLOW_VALID: force u_dut.g_lane[l].COPY.dec_out_valid = 1'b0; \
          DF_STATUS: force u_dut.g_lane[l].COPY.dec_out_status = df_v_status[l][K]; \
          DF_DATA: force u_dut.g_lane[l].COPY.dec_out_data[0] = df_v_bit[l][K]; \
          DF_COUNT: force u_dut.g_lane[l].COPY.dec_out_count = df_v_count[l][K]; \
          DF_ROOTS: force u_dut.g_lane[l].COPY.dec_out_roots[0] = df_v_bit[l][K]; \
          default: force u_dut.g_lane[l].COPY.dec_out_syndrome[0] = df_v_bit[l][K]; \
        endcase \
        @(negedge clk); \
        case (net) \
          DF_FAST_VALID: release u_dut.g_lane[l].COPY.dec_fast_valid; \
          DF_FAST_DATA: release u_dut.g_lane[l].COPY.dec_fast_data[0]; \
          DF_SLOW_VALID: release u_dut.g_lane[l].COPY.dec_out_valid; \
          DF_STATUS: release u_dut.g_lane[l].COPY.dec_out_status; \
          DF_DATA: release u_dut.g_lane[l].COPY.dec_out_data[0]; \
          DF_COUNT: release u_dut.g_lane[l].COPY.dec_out_count; \
          DF_ROOTS: release u_dut.g_lane[l].COPY.dec_out_roots[0]; \
          default: release u_dut.g_lane[l].COPY.dec_out_syndrome[0]; \
        endcase \
        df_once_done[l][K]++; \
      end \
      df_once[l][K] = DF_NONE; \
    end \
  end

for (genvar l = 0; l < DF_LANES; l++) begin : g_df
  `SK_DF_COPY(u_dec, u_chk, DF_PRIMARY)
  `SK_DF_COPY(u_chk, u_dec, DF_CHECKER)
end

`undef SK_DF_COPY
`endif

task automatic df_apply();
`ifdef SK_NETLIST
  `SK_ERR(("tb: the netlist's decoder copies are not reached by name, the test cannot run"));
`else
  ->df_go;
  #0;
`endif
endtask
