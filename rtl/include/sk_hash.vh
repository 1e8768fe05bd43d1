// bank hash: xor of BANK_W-bit fields of the word address
function [BANK_W-1:0] sk_bank_of;
  input [WORD_W-1:0] word;
  integer k;
  begin
    sk_bank_of = {BANK_W{1'b0}};
    for (k = 0; k < WORD_W; k = k + 1) begin
      sk_bank_of[k%BANK_W] = sk_bank_of[k%BANK_W] ^ word[k];
    end
  end
endfunction

/* verilator lint_off UNUSEDSIGNAL */
// the low field only feeds the bank
function [ROW_W-1:0] sk_row_of;
  input [WORD_W-1:0] word;
  begin
    sk_row_of = word[WORD_W-1:BANK_W];
  end
endfunction
/* verilator lint_on UNUSEDSIGNAL */

// fold address {row, bank}
function [WORD_W-1:0] sk_fold_of;
  input [WORD_W-1:0] word;
  begin
    sk_fold_of = {sk_row_of(word), sk_bank_of(word)};
  end
endfunction

// word address of a fold address {row, bank}, the inverse of sk_fold_of: the low field is the
// bank xor the fold of the row's fields
function [WORD_W-1:0] sk_word_of_fold;
  input [WORD_W-1:0] fold;
  reg [BANK_W-1:0] low;
  begin
    low = fold[BANK_W-1:0] ^ sk_bank_of({fold[WORD_W-1:BANK_W], {BANK_W{1'b0}}});
    sk_word_of_fold = {fold[WORD_W-1:BANK_W], low};
  end
endfunction

// crossbar requester whose reads return on a decoder lane
function [REQ_W-1:0] sk_lane_req;
  input integer lane;
  begin
    if (lane == LANE_RMW) sk_lane_req = REQ_RMW[REQ_W-1:0];
    else if (lane == LANE_SCRUB) sk_lane_req = REQ_SCRUB[REQ_W-1:0];
    else sk_lane_req = lane[REQ_W-1:0];
  end
endfunction
