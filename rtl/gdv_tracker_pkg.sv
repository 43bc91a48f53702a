package gdv_tracker_pkg;

  import gdv_pkg::*;

  // write tracker state, one ram word per tracker
  typedef struct packed {
    logic [GROUP_W-1:0] group;
    logic [EPOCH_W-1:0] epoch;
    logic persistent;
    logic [WIN_W-1:0] window;
    logic [LINE_HASH_W-1:0] line_index;
    logic [LINE_BANKS-1:0] line_banks;
  } wr_state_t;

  // held read waiting for the retire sequence
  typedef struct packed {
    ar_seg_t ar;
    logic [WR_SEQ_W-1:0] barrier;
  } held_read_t;

  // line counter index, xor fold of the address above the 256-byte block
  function automatic logic [LINE_HASH_W-1:0] line_hash(input logic [MEM_ADDR_W-1:0] addr);
    logic [LINE_HASH_W-1:0] index;
    index = '0;
    for (int unsigned i = BLOCK_LSB; i < MEM_ADDR_W; i++) begin
      index[(i-BLOCK_LSB)%LINE_HASH_W] ^= addr[i];
    end
    return index;
  endfunction

  // banks touched by a segment, one per 64-byte row
  function automatic logic [LINE_BANKS-1:0] line_banks(input logic [MEM_ADDR_W-1:0] addr,
                                                       input logic [SEG_BEAT_W-1:0] beats);
    logic [SEG_ROW_W-1:0] first;
    logic [SEG_ROW_W:0] last;
    logic [LINE_BANKS-1:0] banks;
    first = addr[BLOCK_LSB-1:ROW_LSB];
    last  = {1'b0, first} + {1'b0, seg_rows(addr, beats)};
    for (int unsigned b = 0; b < LINE_BANKS; b++) begin
      banks[b] = (b >= first) && (b <= last);
    end
    return banks;
  endfunction

endpackage
