// =============================================================================
// tb_ecc.svh : (72,64) Hsiao code of the reference model
// =============================================================================

typedef struct {
  bit [7:0]  syndrome;
  bit        ce;
  bit        ue;
  bit [63:0] data;
} tb_ecc_word_t;

class tb_ecc;
  static bit [7:0] column[64];
  static bit       ready;

  localparam bit [7:0] PoisonMask = 8'h03;

  // Column table as printed in the specification, checked against its rule
  static function void init();
    bit [7:0] table_text[64] = '{
        8'h07,
        8'h0B,
        8'h0D,
        8'h0E,
        8'h13,
        8'h15,
        8'h16,
        8'h19,
        8'h1A,
        8'h1C,
        8'h23,
        8'h25,
        8'h26,
        8'h29,
        8'h2A,
        8'h2C,
        8'h31,
        8'h32,
        8'h34,
        8'h38,
        8'h43,
        8'h45,
        8'h46,
        8'h49,
        8'h4A,
        8'h4C,
        8'h51,
        8'h52,
        8'h54,
        8'h58,
        8'h61,
        8'h62,
        8'h64,
        8'h68,
        8'h70,
        8'h83,
        8'h85,
        8'h86,
        8'h89,
        8'h8A,
        8'h8C,
        8'h91,
        8'h92,
        8'h94,
        8'h98,
        8'hA1,
        8'hA2,
        8'hA4,
        8'hA8,
        8'hB0,
        8'hC1,
        8'hC2,
        8'hC4,
        8'hC8,
        8'hD0,
        8'hE0,
        8'h1F,
        8'h2F,
        8'h37,
        8'h3B,
        8'h3D,
        8'h3E,
        8'h4F,
        8'h57
    };
    int index;
    if (ready) return;

    index = 0;
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 3 && index < 64) begin
        if (table_text[index] != value[7:0]) tb_log::error($sformatf("ECC table entry %0d", index));
        index++;
      end
    end
    for (int value = 0; value < 256; value++) begin
      if ($countones(value) == 5 && index < 64) begin
        if (table_text[index] != value[7:0]) tb_log::error($sformatf("ECC table entry %0d", index));
        index++;
      end
    end

    foreach (table_text[i]) column[i] = table_text[i];
    ready = 1'b1;
  endfunction

  static function bit [7:0] check(bit [63:0] data);
    bit [7:0] result;
    init();
    result = '0;
    for (int i = 0; i < 64; i++) if (data[i]) result ^= column[i];
    return result;
  endfunction

  // Beat b of the burst at bits 72b+71:72b, check byte on lane 8
  static function bit [575:0] encode_line(bit [511:0] line, bit poison);
    bit [575:0] burst;
    bit [  7:0] code;
    for (int b = 0; b < 8; b++) begin
      code = check(line[64*b+:64]);
      if (poison) code ^= PoisonMask;
      burst[72*b+:72] = {code, line[64*b+:64]};
    end
    return burst;
  endfunction

  static function tb_ecc_word_t decode_word(bit [71:0] word);
    tb_ecc_word_t result;
    result.data     = word[63:0];
    result.syndrome = word[71:64] ^ check(word[63:0]);
    result.ce       = 1'b0;
    result.ue       = 1'b0;
    if (result.syndrome != 0) begin
      if ($countones(result.syndrome) == 1) begin
        result.ce = 1'b1;
      end else begin
        result.ue = 1'b1;
        for (int i = 0; i < 64; i++) begin
          if (column[i] == result.syndrome) begin
            result.data[i] = ~result.data[i];
            result.ce      = 1'b1;
            result.ue      = 1'b0;
          end
        end
      end
    end
    return result;
  endfunction
endclass
