// axi4 beat addressing, needs DATA_W in the including scope

function automatic longint axb_bytes(input int size);
  return longint'(1) << size;
endfunction

function automatic longint axb_addr(input longint start, input int len, input int size,
                                    input int burst, input int n);
  longint nbytes;
  longint aligned;
  longint total;
  longint boundary;
  longint addr;
  nbytes  = axb_bytes(size);
  aligned = (start / nbytes) * nbytes;
  if (burst == 0 || n == 0) return start;
  if (burst == 2) begin
    total    = nbytes * (len + 1);
    boundary = (start / total) * total;
    addr     = start + n * nbytes;
    if (addr >= boundary + total) addr = addr - total;
    return addr;
  end
  return aligned + n * nbytes;
endfunction

// active byte lanes of beat n
function automatic logic [DATA_W/8-1:0] axb_lanes(input longint start, input int len,
                                                  input int size, input int burst, input int n);
  longint nbytes;
  longint addr;
  longint aligned;
  longint lower;
  longint upper;
  logic [DATA_W/8-1:0] lanes;
  nbytes  = axb_bytes(size);
  addr    = axb_addr(start, len, size, burst, n);
  aligned = (addr / nbytes) * nbytes;
  lower   = addr % (DATA_W / 8);
  upper   = (aligned + nbytes - 1) % (DATA_W / 8);
  lanes   = '0;
  for (longint b = lower; b <= upper; b++) lanes[b] = 1'b1;
  return lanes;
endfunction

function automatic bit axb_illegal(input longint start, input int len, input int size,
                                   input int burst);
  longint nbytes;
  nbytes = axb_bytes(size);
  if (nbytes > DATA_W / 8) return 1;
  if (burst == 3) return 1;
  if (burst == 2) begin
    if (!(len == 1 || len == 3 || len == 7 || len == 15)) return 1;
    if (start % nbytes != 0) return 1;
  end
  if (burst == 0 && len > 15) return 1;
  if (burst == 1) begin
    if ((start / 4096) != (((start / nbytes) * nbytes + nbytes * (len + 1) - 1) / 4096)) return 1;
  end
  return 0;
endfunction
