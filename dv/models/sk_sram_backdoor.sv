module sk_sram_backdoor #(
    parameter ROWS  = 2048,
    parameter WIDTH = 275
) (
    input clk
);

  // must match the tiling of sk_sram_1p
  localparam TILE_ROWS = 2048;
  localparam TILE_BITS = 39;
  localparam WIDE_BITS = 256;
  localparam NARROW_BITS = 32;
  localparam WIDE_ROWS = 256;
  localparam FLOP_BITS = 4096;
  localparam FLOPS = ROWS * WIDTH <= FLOP_BITS;
  localparam COLS = (WIDTH + TILE_BITS - 1) / TILE_BITS;
  localparam DEPTH = (ROWS > TILE_ROWS) ? ROWS / TILE_ROWS : 1;
  localparam PAD_W = (ROWS == WIDE_ROWS) ? WIDE_BITS + NARROW_BITS : COLS * TILE_BITS;
  localparam WIDE_MACROS = (WIDTH > WIDE_BITS) ? 2 : 1;
  localparam MACROS = FLOPS ? 1 : (ROWS == WIDE_ROWS) ? WIDE_MACROS : COLS * DEPTH;

  // A task cannot select a generate instance by a run-time index, so each macro has its own
  // process that serves a broadcast request. The caller waits for all of them in the same
  // time step, which keeps the tasks free of simulation time. The processes sleep on req_go
  // rather than in a wait on req_seq, because Verilator resumes a process held in a wait on an
  // expression several times a cycle, and the full cube has 512 of them.
  /* verilator lint_off MULTIDRIVENPROC */
  // every macro process counts itself done
  int               req_seq;
  event             req_go;
  int               req_done;
  int               req_row;
  bit               req_write;
  /* verilator lint_off UNUSEDSIGNAL */
  // pad columns are never returned
  logic [PAD_W-1:0] req_wdata;
  logic [PAD_W-1:0] req_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (FLOPS) begin : g_bd_flop
      // a flop array has no backdoor, its words are reached through the design
      int seen_flop;
      initial begin
        seen_flop = req_seq;
        forever begin
          while (req_seq == seen_flop) @(req_go);
          seen_flop = req_seq;
          $error("%m: %s of row %0d, the flop array of %0d words has no backdoor",
                 req_write ? "poke" : "peek", req_row, ROWS);
          req_rdata = {PAD_W{1'bx}};
          req_done  = req_done + 1;
        end
      end
    end else if (ROWS == WIDE_ROWS) begin : g_bd_wide
      int seen_lo;
      initial begin
        seen_lo = req_seq;
        forever begin
          while (req_seq == seen_lo) @(req_go);
          seen_lo = req_seq;
          if (req_write) g_wide.u_macro_lo.bd_poke(req_row, req_wdata[WIDE_BITS-1:0]);
          else g_wide.u_macro_lo.bd_peek(req_row, req_rdata[WIDE_BITS-1:0]);
          req_done = req_done + 1;
        end
      end

      if (WIDTH > WIDE_BITS) begin : g_bd_hi
        int seen_hi;
        initial begin
          seen_hi = req_seq;
          forever begin
            while (req_seq == seen_hi) @(req_go);
            seen_hi = req_seq;
            if (req_write)
              g_wide.g_hi.u_macro_hi.bd_poke(req_row, req_wdata[WIDE_BITS+:NARROW_BITS]);
            else g_wide.g_hi.u_macro_hi.bd_peek(req_row, req_rdata[WIDE_BITS+:NARROW_BITS]);
            req_done = req_done + 1;
          end
        end
      end
    end else begin : g_bd_tiled
      for (genvar dep = 0; dep < DEPTH; dep++) begin : g_bd_dep
        for (genvar col = 0; col < COLS; col++) begin : g_bd_col
          int seen;
          initial begin
            seen = req_seq;
            forever begin
              while (req_seq == seen) @(req_go);
              seen = req_seq;
              if (req_row / TILE_ROWS == dep) begin
                if (req_write) begin
                  g_tiled.g_dep[dep].g_col[col].u_macro.bd_poke(
                      req_row % TILE_ROWS, req_wdata[col*TILE_BITS+:TILE_BITS]);
                end else begin
                  g_tiled.g_dep[dep].g_col[col].u_macro.bd_peek(
                      req_row % TILE_ROWS, req_rdata[col*TILE_BITS+:TILE_BITS]);
                end
              end
              req_done = req_done + 1;
            end
          end
        end
      end
    end
  endgenerate
  /* verilator lint_on MULTIDRIVENPROC */

  task automatic run(input integer row, input bit write);
    if (row < 0 || row >= ROWS) $error("%m: row %0d outside 0 to %0d", row, ROWS - 1);
    req_row   = row;
    req_write = write;
    req_done  = 0;
    req_seq   = req_seq + 1;
    ->req_go;
    wait (req_done == MACROS);
  endtask

  // whole word in physical columns
  task automatic peek(input integer row, output logic [WIDTH-1:0] word);
    run(row, 1'b0);
    word = req_rdata[WIDTH-1:0];
  endtask

  task automatic poke(input integer row, input logic [WIDTH-1:0] word);
    req_wdata = {PAD_W{1'b0}};
    req_wdata[WIDTH-1:0] = word;
    run(row, 1'b1);
  endtask

  // clock edges seen by the macros, so a test can tell that a retained bank was never clocked
  longint edges;

  always @(posedge clk) begin
    edges <= edges + 1;
  end

  task automatic clock_edges(output longint count);
    count = edges;
  endtask

  task automatic flip_bit(input integer row, input integer col);
    logic [WIDTH-1:0] word;
    if (col < 0 || col >= WIDTH) $error("%m: column %0d outside 0 to %0d", col, WIDTH - 1);
    peek(row, word);
    word[col] = ~word[col];
    poke(row, word);
  endtask

endmodule

bind sk_sram_1p sk_sram_backdoor #(
    .ROWS (ROWS),
    .WIDTH(WIDTH)
) u_backdoor (.clk(clk));
