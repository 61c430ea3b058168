// DLLP byte-0 map lookup, shared by transmit (rewrite) and receive (restore)
module ptm_arb_map
  import ptm_arb_pkg::*;
#(
    parameter bit RESTORE = 1'b0
) (
    input  ptm_map_row_t          rows    [MAP_ROWS],
    input  logic                  stack_id,
    input  logic                  ofc,
    input  logic            [7:0] byte0,
    output ptm_map_result_t       result
);

  logic [MAP_ROWS-1:0] hit;

  // row compare
  always_comb begin
    for (int i = 0; i < MAP_ROWS; i++) begin
      logic [7:0] key;
      key = RESTORE ? byte0 ^ rows[i].xor_value : byte0;
      hit[i] = rows[i].valid && rows[i].ofc == ofc && (RESTORE || rows[i].stack_id == stack_id)
          && (key & rows[i].mask) == (rows[i].match & rows[i].mask);
    end
  end

  // lowest row wins
  always_comb begin
    result = '0;
    for (int i = MAP_ROWS - 1; i >= 0; i--) begin
      if (hit[i]) begin
        result.hit = 1'b1;
        result.stack_id = rows[i].stack_id;
        result.replace = rows[i].replace;
        result.byte0 = byte0 ^ rows[i].xor_value;
      end
    end
  end

endmodule
