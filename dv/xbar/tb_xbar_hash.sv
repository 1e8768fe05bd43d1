module tb_xbar_hash #(
    parameter int DATA_W = 256,
    parameter int ECC_T  = 2,
    parameter int GF_M   = 9,
    parameter int BANKS  = 16,
    parameter int ROWS   = 33554432 / (BANKS * DATA_W),
    parameter int PORTS  = 4,
    parameter int ID_W   = 6,
    parameter int ADDR_W = 32
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output logic ok
);

  `include "sk_params.vh"
  `include "sk_hash.vh"

  // the address map's rule: xor of BANK_W-bit fields from bit 0 upward
  function automatic int model_bank(input int word);
    int bank;
    bank = 0;
    for (int lo = 0; lo < WORD_W; lo += BANK_W) bank ^= (word >> lo) & (BANKS - 1);
    return bank;
  endfunction

  initial begin
    done = 1'b0;
    ok   = 1'b0;
  end

  always @(posedge clk) begin
    if (start) begin
      int bad;
      int runs;
      bad  = 0;
      runs = 0;

      // the design's hash and row against the model, every word
      for (int w = 0; w < NWORDS; w++) begin
        if (int'(sk_bank_of(
                WORD_W'(w)
            )) != model_bank(
                w
            ) || int'(sk_row_of(
                WORD_W'(w)
            )) != (w >> BANK_W)) begin
          if (bad < 5)
            $display(
                "FAIL hash at %0d banks: word %0h bank %0d, model %0d",
                BANKS,
                w,
                sk_bank_of(
                    WORD_W'(w)
                ),
                model_bank(
                    w
                )
            );
          bad++;
        end
      end

      // aligned runs of BANKS words at stride 2^s, s = 0 for sequential runs
      for (int s = 0; s + BANK_W <= WORD_W; s++) begin
        for (int base = 0; base < NWORDS; base += BANKS << s) begin
          logic [BANKS-1:0] seen;
          seen = '0;
          for (int k = 0; k < BANKS; k++) seen[model_bank(base+(k<<s))] = 1'b1;
          runs++;
          if (!(&seen)) begin
            if (bad < 5)
              $display(
                  "FAIL hash at %0d banks: run at %0h stride %0d misses banks %b",
                  BANKS,
                  base,
                  1 << s,
                  ~seen
              );
            bad++;
          end
        end
      end

      $display("hash: %0d banks, %0d words compared, %0d aligned runs, %0d failures", BANKS,
               NWORDS, runs, bad);
      ok   <= bad == 0;
      done <= 1'b1;
    end
  end

endmodule
