// Normalization reciprocal table

module mfrb_norm_recip #(
  parameter  int unsigned INDEX_W = 7,
  parameter  int unsigned RECIP_W = 10,
  localparam int unsigned ENTRIES = 1 << INDEX_W
) (
  input  logic [INDEX_W-1:0] recip_index,
  output logic [RECIP_W-1:0] recip_value
);

  localparam int unsigned UNITY = 65536;

  typedef logic [ENTRIES-1:0][RECIP_W-1:0] table_t;

  // Round 2^16 / m for every mantissa m from 128 to 255
  function automatic table_t build_table();
    table_t entries;
    for (int unsigned index = 0; index < ENTRIES; index++) begin
      int unsigned mantissa = ENTRIES + index;
      entries[index] = RECIP_W'((UNITY + mantissa / 2) / mantissa);
    end
    return entries;
  endfunction

  localparam table_t RECIP_TABLE = build_table();

  assign recip_value = RECIP_TABLE[recip_index];

endmodule
