// =============================================================================
// tb_map.svh : line address to DRAM address
// =============================================================================

typedef struct {
  int rank;
  int bg;
  int ba;
  int row;
  int col;
} tb_daddr_t;

typedef struct {
  bit        write;
  tb_daddr_t where;
} tb_trace_t;

class tb_addr_map;
  bit two_ranks;
  int row_bits   = 16;
  bit bank_hash;

  function longint unsigned capacity_lines();
    return 64'd1 << (11 + int'(two_ranks) + row_bits);
  endfunction

  function bit in_range(bit [35:0] addr);
    return (longint'(addr) >> 6) < capacity_lines();
  endfunction

  // col is the line column, the DRAM column is col * 8
  function tb_daddr_t decode(bit [29:0] line);
    tb_daddr_t result;
    int        row_shift;
    row_shift   = two_ranks ? 12 : 11;
    result.bg   = int'(line[1:0]);
    result.col  = int'(line[8:2]);
    result.ba   = int'(line[10:9]);
    result.rank = two_ranks ? int'(line[11]) : 0;
    result.row  = int'((line >> row_shift) & ((30'd1 << row_bits) - 1));
    if (bank_hash) begin
      result.ba ^= result.row & 3;
      result.bg ^= (result.row >> 2) & 3;
    end
    return result;
  endfunction

  // Inverse of decode, for the commands seen on the DFI
  function bit [29:0] encode(tb_daddr_t where);
    bit [29:0] line;
    int        row_shift;
    int        bg;
    int        ba;
    row_shift = two_ranks ? 12 : 11;
    bg        = where.bg;
    ba        = where.ba;
    if (bank_hash) begin
      ba ^= where.row & 3;
      bg ^= (where.row >> 2) & 3;
    end
    line = (30'(where.row & ((1 << row_bits) - 1)) << row_shift) | (30'(ba & 3) << 9) |
        (30'(where.col & 8'h7f) << 2) | 30'(bg & 3);
    if (two_ranks) line |= 30'(where.rank & 1) << 11;
    return line;
  endfunction

  // ECC_LOG_ADDR packing {rank, row, ba, bg, col}
  function bit [29:0] log_address(bit [29:0] line);
    tb_daddr_t where;
    where = decode(line);
    return (30'(where.rank) << 28) | (30'(where.row) << 11) | (30'(where.ba) << 9) |
        (30'(where.bg) << 7) | 30'(where.col);
  endfunction

  function string text(bit [29:0] line);
    tb_daddr_t where;
    where = decode(line);
    return $sformatf(
        "line %h (rank %0d bg %0d ba %0d row %h col %0d)",
        line,
        where.rank,
        where.bg,
        where.ba,
        where.row,
        where.col
    );
  endfunction
endclass
