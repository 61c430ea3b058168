// DLLP classification lookup: first valid matching row of the kind's sixteen
module ptm_dllp_classify
  import ptm_pkg::*;
(
    input  logic            [         7:0] byte0,
    input  logic                           ofc,
    input  ptm_cls_row_t    [CLS_ROWS-1:0] table_rows,
    output ptm_cls_result_t                result
);

  ptm_cls_row_t [CLS_ROWS_PER_KIND-1:0] rows;
  logic [CLS_ROWS_PER_KIND-1:0] row_hit;
  logic [CLS_ROWS_PER_KIND-1:0] row_first;

  // rows of this kind
  always_comb begin
    for (int i = 0; i < CLS_ROWS_PER_KIND; i++) begin
      rows[i] = ofc ? table_rows[CLS_ROWS_PER_KIND+i] : table_rows[i];
      row_hit[i] = rows[i].valid && (((byte0 ^ rows[i].match) & rows[i].mask) == 8'h00);
    end
  end

  // lowest hit wins
  always_comb begin
    logic seen;
    seen = 1'b0;
    for (int i = 0; i < CLS_ROWS_PER_KIND; i++) begin
      row_first[i] = row_hit[i] && !seen;
      seen = seen || row_hit[i];
    end
  end

  always_comb begin
    result = '0;
    result.hit = |row_hit;
    for (int i = 0; i < CLS_ROWS_PER_KIND; i++) begin
      if (row_first[i]) begin
        result.slot    = result.slot | rows[i].slot;
        result.replace = result.replace | rows[i].replace;
      end
    end
  end

endmodule
