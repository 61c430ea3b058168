// Assertions bound into ptm_arb_ctrl
module ptm_arb_ctrl_checker
  import ptm_pkg::*;
  import ptm_arb_pkg::*;
#(
    parameter int COUNTER_NUM   = 2 * STACK_CNT_NUM + 2,
    parameter int ERR_CLASS_NUM = ptm_arb_pkg::ERR_NUM
) (
    input logic clk,
    input logic rst_n,

    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic        write_access,

    input logic      [       1:0] ad_pl_state_sts,
    input logic                   ad_pl_nio_req,
    input ptm_link_e              link_state,
    input logic      [STACKS-1:0] stack_enable,
    input logic      [STACKS-1:0] stack_active,
    input logic      [STACKS-1:0] stack_flush,
    input logic      [       1:0] pl_state_sts   [STACKS],
    input logic      [STACKS-1:0] pl_nio_req,

    input logic [STACKS-1:0] msg_req,
    input logic [STACKS-1:0] msg_grant,

    input ptm_map_row_t                map_row[MAP_ROWS],
    input logic         [WEIGHT_W-1:0] weight [  STACKS],

    input logic [ERR_CLASS_NUM-1:0] err_status,
    input logic [ERR_CLASS_NUM-1:0] irq_enable,
    input logic                     irq,
    input logic [        CNT_W-1:0] counter   [COUNTER_NUM],
    input logic [  COUNTER_NUM-1:0] cnt_clear
);

  localparam int MAP_W = $bits(ptm_map_row_t);
  localparam logic [31:0] MAP_USED_BITS = 32'hF0FF_FFFF;

  logic transfer_done;
  logic map_hit;
  logic cnt_hit;
  logic base_hit;
  logic in_map;
  logic map_access;
  int   map_index;

  assign transfer_done = psel && penable && pready;

  // register map, decoded from the address ranges
  always_comb begin
    base_hit = 1'b0;
    case (paddr)
      ARB_ID, ARB_CTRL, ARB_STATUS, ARB_IRQ_EN, ARB_ERR_STATUS, ARB_WEIGHT, ARB_CNT_RX_UNMAPPED,
      ARB_CNT_RX_PARTIAL:
      base_hit = 1'b1;
      default: base_hit = 1'b0;
    endcase
  end

  assign map_index = (int'(paddr) - int'(ARB_MAP_BASE)) / 4;
  assign map_hit   = (paddr[1:0] == 2'b00) && (paddr >= ARB_MAP_BASE) && (map_index < MAP_ROWS);

  always_comb begin
    cnt_hit = 1'b0;
    for (int s = 0; s < STACKS; s++) begin
      for (int k = 0; k < STACK_CNT_NUM; k++) begin
        if (int'(paddr) == int'(ARB_CNT_BASE) + s * int'(ARB_CNT_STACK_STRIDE) + 4 * k) begin
          cnt_hit = 1'b1;
        end
      end
    end
  end

  assign in_map = base_hit || map_hit || cnt_hit;
  assign map_access = transfer_done && pwrite && map_hit;

  // the refusal rule, from the row as it is and the row as the write would leave it
  ptm_map_row_t row_now;
  ptm_map_row_t row_after;
  logic [STACKS-1:0] row_names;
  logic refuse_expected;

  always_comb begin
    row_now = '0;
    if (map_hit) row_now = map_row[map_index];
    for (int b = 0; b < 4; b++) begin
      row_after[8*b+:8] = pstrb[b] ? pwdata[8*b+:8] : row_now[8*b+:8];
    end
    row_after = row_after & MAP_USED_BITS;
    row_names = '0;
    if (row_now.valid) row_names[row_now.stack_id] = 1'b1;
    if (row_after.valid) row_names[row_after.stack_id] = 1'b1;
    refuse_expected = |(row_names & stack_active);
  end

  logic [MAP_ROWS*MAP_W-1:0] map_flat;

  for (genvar n = 0; n < MAP_ROWS; n++) begin : g_map_flat
    assign map_flat[n*MAP_W+:MAP_W] = map_row[n];
  end

  // Checks follow the sampled reset, because a testbench may drive rst_n at the clock edge and
  // the current value would turn them on one edge early.
  default clocking @(posedge clk);
  endclocking
  // verilog_format: off
  default disable iff (!$sampled(rst_n));
  // verilog_format: on

  // APB slave
  no_write_in_reset :
  assert property (disable iff (1'b0) !rst_n |-> !write_access)
  else $error("write accepted in reset");

  error_for_unmapped :
  assert property (transfer_done && !map_access |-> pslverr == !in_map)
  else $error("pslverr does not match the register map at %h", paddr);

  unmapped_reads_zero :
  assert property (transfer_done && !pwrite && !in_map |-> prdata == '0)
  else $error("out-of-map read returned data");

  id_read :
  assert property (transfer_done && !pwrite && (paddr == ARB_ID) |-> prdata == ARB_ID_VALUE)
  else $error("ID read returned %h", prdata);

  // map rows
  map_write_refusal :
  assert property (map_access |-> pslverr == refuse_expected)
  else
    $error(
        "map write at %h: pslverr %0b, stacks named %b, active %b",
        paddr,
        pslverr,
        row_names,
        stack_active
    );

  refused_row_kept :
  assert property (map_access && pslverr |=> $stable(map_flat))
  else $error("refused map write changed the table");

  refused_raises_class :
  assert property (map_access && pslverr |=> err_status[ERR_MAP_REFUSED])
  else $error("refused map write did not raise ERR_MAP_REFUSED");

  logic [MAP_W-1:0] row_expected;
  logic [MAP_ROWS*MAP_W-1:0] map_flat_before;
  logic map_written;
  int written_index;

  always_ff @(posedge clk) begin
    row_expected <= row_after;
    written_index <= map_index;
    map_written <= map_access && !pslverr;
    map_flat_before <= map_flat;
  end

  accepted_row_written :
  assert property (map_written |-> map_flat[written_index*MAP_W+:MAP_W] == row_expected)
  else $error("accepted map write to row %0d not applied", written_index);

  rows_change_only_by_write :
  assert property ($past(rst_n) && (map_flat != map_flat_before) |-> map_written)
  else $error("map table changed without an accepted write");

  for (genvar n = 0; n < MAP_ROWS; n++) begin : g_map_reserved
    map_reserved_zero :
    assert property (map_row[n].reserved == '0)
    else $error("map row %0d holds reserved bits", n);
  end

  // link state and what each stack sees
  link_state_registered :
  assert property ($past(rst_n) |-> link_state == ptm_link_e'($past(ad_pl_state_sts)))
  else $error("link state is not ad_pl_state_sts of the previous cycle");

  logic [STACKS-1:0] nio_expected;

  always_ff @(posedge clk) nio_expected <= {STACKS{ad_pl_nio_req && rst_n}} & stack_active;

  for (genvar s = 0; s < STACKS; s++) begin : g_stack
    state_reset_in_virtual_reset :
    assert property (!stack_active[s] |-> pl_state_sts[s] == LINK_RESET)
    else $error("stack %0d in virtual Reset sees state %0d", s, pl_state_sts[s]);

    state_follows_link :
    assert property (stack_active[s] |-> pl_state_sts[s] == link_state)
    else $error("Active stack %0d sees %0d, link state %0d", s, pl_state_sts[s], link_state);

    nio_req_registered :
    assert property (pl_nio_req[s] == nio_expected[s])
    else $error("pl_nio_req of stack %0d is not last cycle's request while Active", s);

    weight_nonzero :
    assert property (weight[s] != '0)
    else $error("weight of stack %0d is 0", s);

    grant_needs_request :
    assert property (msg_grant[s] |-> msg_req[s])
    else $error("message grant to stack %0d without a request", s);

    // A request may be withdrawn by the enable, by the link leaving Active or by a flush.
    request_held_until_grant :
    assert property ($fell(
        msg_req[s]
    ) |-> $past(
        msg_grant[s]
    ) || !stack_enable[s] || $past(
        !stack_enable[s]
    ) || (link_state != LINK_ACTIVE) || ($past(
        link_state
    ) != LINK_ACTIVE) || stack_flush[s] || $past(
        stack_flush[s]
    ))
    else $error("message request of stack %0d dropped without a grant", s);
  end

  reset_outputs :
  assert property (disable iff (1'b0) !rst_n |=> (pl_nio_req == '0) && !irq
      && (pl_state_sts[0] == LINK_RESET) && (pl_state_sts[1] == LINK_RESET))
  else $error("stack-side outputs or irq not quiet after reset");

  // status and interrupt
  logic irq_expected;

  always_ff @(posedge clk) irq_expected <= |(err_status & irq_enable);

  irq_registered :
  assert property ($past(rst_n) |-> irq == irq_expected)
  else $error("irq is not last cycle's ERR_STATUS & IRQ_EN");

  // Last cycle's values, kept per loop instance. An edge that sampled rst_n low counts as a
  // clear, because the copy still holds the value from before a one-cycle reset.
  logic [ERR_CLASS_NUM-1:0] status_before;
  logic [ERR_CLASS_NUM-1:0] status_cleared;

  for (genvar i = 0; i < ERR_CLASS_NUM; i++) begin : g_status
    always_ff @(posedge clk) begin
      status_before[i] <= err_status[i];
      status_cleared[i] <= (write_access && (paddr == ARB_ERR_STATUS) && pwdata[i] && pstrb[i/8])
          || !rst_n;
    end

    status_cleared_by_write :
    assert property (status_before[i] && !err_status[i] |-> status_cleared[i])
    else $error("ERR_STATUS bit %0d cleared without a write", i);
  end

  // counters only grow and stop at all ones, until written
  logic [CNT_W-1:0] count_before[COUNTER_NUM];
  logic [COUNTER_NUM-1:0] count_cleared;

  for (genvar n = 0; n < COUNTER_NUM; n++) begin : g_counter
    always_ff @(posedge clk) begin
      count_before[n]  <= counter[n];
      count_cleared[n] <= cnt_clear[n] || !rst_n;
    end

    counter_monotonic :
    assert property (counter[n] < count_before[n] |-> count_cleared[n])
    else $error("counter %0d went down without a write", n);

    counter_saturates :
    assert property (count_before[n] == '1 && !count_cleared[n] |-> counter[n] == '1)
    else $error("counter %0d left all ones without a write", n);

    counter_small_steps :
    assert property (!count_cleared[n] |-> counter[n] - count_before[n] < 8)
    else $error("counter %0d jumped from %h to %h", n, count_before[n], counter[n]);
  end

  // each error counter raises its class at the same edge
  localparam int ERR_COUNTER[STACK_ERR_NUM] = '{
      CNT_DLLP_MALFORMED,
      CNT_DLLP_UNMAPPED,
      CNT_DLLP_FULL,
      CNT_DLLP_OFC_CHANGE,
      CNT_FLIT_BITS,
      CNT_MSG_BAD,
      CNT_FLIT_RX_DROP,
      CNT_RX_DLLP_MALFORMED
  };

  for (genvar s = 0; s < STACKS; s++) begin : g_err_stack
    for (genvar c = 0; c < STACK_ERR_NUM; c++) begin : g_class
      localparam int N = s * STACK_CNT_NUM + ERR_COUNTER[c];

      counter_raises_class :
      assert property (counter[N] != count_before[N] && !count_cleared[N]
          |-> err_status[s*STACK_ERR_NUM+c])
      else $error("stack %0d counter %0d moved without error class %0d", s, ERR_COUNTER[c], c);
    end
  end

endmodule

bind ptm_arb_ctrl ptm_arb_ctrl_checker #(
    .COUNTER_NUM  (COUNTER_NUM),
    .ERR_CLASS_NUM(ERR_CLASS_NUM)
) u_ctrl_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .write_access   (write_access),
    .ad_pl_state_sts(ad_pl_state_sts),
    .ad_pl_nio_req  (ad_pl_nio_req),
    .link_state     (link_state),
    .stack_enable   (stack_enable),
    .stack_active   (stack_active),
    .stack_flush    (stack_flush),
    .pl_state_sts   (pl_state_sts),
    .pl_nio_req     (pl_nio_req),
    .msg_req        (msg.req),
    .msg_grant      (msg.grant),
    .map_row        (map_row),
    .weight         (weight),
    .err_status     (err_status),
    .irq_enable     (irq_enable),
    .irq            (irq),
    .counter        (counter),
    .cnt_clear      (cnt_clear)
);

bind ptm_arb_ctrl ptm_apb_checker u_apb_checker (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .pwdata (pwdata),
    .pstrb  (pstrb),
    .pready (pready),
    .pslverr(pslverr)
);
