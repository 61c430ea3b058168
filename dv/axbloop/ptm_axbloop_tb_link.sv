// One direction of the link between the two bridges: a wire of half the round trip, and the
// transaction layers' flow control for the receiving bridge's credits
module ptm_axbloop_tb_link
  import ptm_axb_pkg::*;
  import ptm_axbloop_tb_pkg::*;
#(
    parameter int DIR = 0
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,

    // sending bridge
    input  logic                 tx_valid,
    output logic                 tx_ready,
    input  logic                 tx_sop,
    input  logic                 tx_eop,
    input  logic [    HDR_W-1:0] tx_hdr,
    input  logic [   DATA_W-1:0] tx_data,
    output logic [ FC_HDR_W-1:0] fc_ph,
    output logic [FC_DATA_W-1:0] fc_pd,
    output logic [ FC_HDR_W-1:0] fc_nph,
    output logic [FC_DATA_W-1:0] fc_npd,
    output logic [ FC_HDR_W-1:0] fc_cplh,
    output logic [FC_DATA_W-1:0] fc_cpld,
    output logic [   FC_NUM-1:0] fc_inf,

    // receiving bridge
    output logic              rx_valid,
    output logic              rx_sop,
    output logic              rx_eop,
    output logic [ HDR_W-1:0] rx_hdr,
    output logic [DATA_W-1:0] rx_data,
    input  logic [       1:0] ret_ph,
    input  logic [       8:0] ret_pd,
    input  logic [       1:0] ret_nph,
    input  logic [       1:0] ret_npd
);

  // credit types of the receiving bridge, in this order
  localparam int PH = 0;
  localparam int PD = 1;
  localparam int NPH = 2;
  localparam int NPD = 3;
  localparam int TYPES = 4;

  typedef struct {
    longint due;
    logic sop;
    logic eop;
    logic [HDR_W-1:0] hdr;
    logic [DATA_W-1:0] data;
  } beat_t;

  typedef struct {int limit[TYPES];} limits_t;

  loop_rng rng;
  beat_t flight[$];
  limits_t pipe[$];
  int presented[TYPES];
  int tx_consumed[TYPES];
  int rx_consumed[TYPES];
  int rx_returned[TYPES];
  bit up_seen;
  longint down_edge;
  bit in_tlp;
  int beats_seen;
  int beats_due;

  function automatic int initial_credits(int t);
    case (t)
      PH: return RX_PH_CREDITS;
      PD: return RX_PD_CREDITS;
      NPH: return RX_NPH_CREDITS;
      default: return RX_NPD_CREDITS;
    endcase
  endfunction

  function automatic int width_of(int t);
    return (t == PH || t == NPH) ? FC_HDR_W : FC_DATA_W;
  endfunction

  function automatic int tlp_class(logic [HDR_W-1:0] hdr);
    logic [4:0] kind = hdr_type(hdr);
    if (kind == TYPE_MEM && hdr_has_data(hdr)) return CLASS_P;
    if (kind == TYPE_MEM) return CLASS_NP;
    if (kind == TYPE_CPL) return CLASS_CPL;
    return -1;
  endfunction

  function automatic void needs(logic [HDR_W-1:0] hdr, output int need[TYPES]);
    int kind = tlp_class(hdr);
    foreach (need[t]) need[t] = 0;
    case (kind)
      CLASS_P: begin
        need[PH] = 1;
        need[PD] = int'(data_credits(hdr_length(hdr)));
      end
      CLASS_NP: need[NPH] = 1;
      default:  ;
    endcase
  endfunction

  function automatic int beats_of(logic [HDR_W-1:0] hdr);
    int dws = hdr_length(hdr) == '0 ? 1024 : int'(hdr_length(hdr));
    return hdr_has_data(hdr) ? (dws + DW_PER_BEAT - 1) / DW_PER_BEAT : 1;
  endfunction

  function automatic logic [15:0] req_id(int side);
    return side == 0 ? 16'h0100 : 16'h0200;
  endfunction

  // the fields that the bridge writes the same way on every TLP of this bench
  function automatic void check_header(logic [HDR_W-1:0] hdr);
    string name = $sformatf("link %0d: TLP %h", DIR, hdr);
    int kind = tlp_class(hdr);
    case (kind)
      CLASS_P, CLASS_NP: begin
        ptm_req_hdr_t r = unpack_req_hdr(hdr);
        if (r.tc != 0 || r.ep) fail($sformatf("%s has TC %0d EP %0d", name, r.tc, r.ep));
        if (r.requester_id != req_id(DIR))
          fail($sformatf("%s has requester ID %h", name, r.requester_id));
        if (hdr_is_4dw(hdr) != (r.address[63:32] != '0))
          fail($sformatf("%s has a %0d DW header for its address", name, hdr_is_4dw(hdr) ? 4 : 3));
        if (r.length == 10'd1 && r.last_be != '0) fail($sformatf("%s has Last DW BE set", name));
        if (kind == CLASS_P && r.tag != '0) fail($sformatf("%s has a tag", name));
        if (kind == CLASS_NP && r.tag >= TAGS) fail($sformatf("%s has tag %0d", name, r.tag));
      end
      CLASS_CPL: begin
        ptm_cpl_hdr_t c = unpack_cpl_hdr(hdr);
        if (c.status != CPL_SC || c.ep || hdr[H_BCM_BIT])
          fail($sformatf("%s has status %0d EP %0d BCM %0d", name, c.status, c.ep, hdr[H_BCM_BIT]));
        if (c.completer_id != req_id(DIR) || c.requester_id != req_id(1 - DIR))
          fail($sformatf("%s has completer %h requester %h", name, c.completer_id, c.requester_id));
      end
      default: fail($sformatf("%s is of a type the bridge does not send", name));
    endcase
  endfunction

  function automatic void restart_session();
    flight.delete();
    pipe.delete();
    for (int t = 0; t < TYPES; t++) begin
      presented[t]   = initial_credits(t);
      tx_consumed[t] = 0;
      rx_consumed[t] = 0;
      rx_returned[t] = 0;
    end
    in_tlp = 1'b0;
  endfunction

  initial begin
    rng = new(3000 + DIR);
    restart_session();
    up_seen   = 1'b0;
    down_edge = 0;
    tx_ready  = 1'b0;
    rx_valid  = 1'b0;
  end

  always @(posedge clk) begin
    automatic int delay = rtt / 2 < 1 ? 1 : rtt / 2;
    if (!rst_n) begin
      // the bridges' counters restart with them
      restart_session();
      for (int c = 0; c < 3; c++) link_tlps[DIR][c] = 0;
      link_payload_beats[DIR] = 0;
      up_seen = 1'b0;
      down_edge = cycle;
      tx_ready <= 1'b0;
      rx_valid <= 1'b0;
    end else begin
      // link state as the bridges sample it
      if (link_up && !up_seen) restart_session();
      if (!link_up && up_seen) begin
        down_edge = cycle;
        link_beats_dropped[DIR] += flight.size();
        flight.delete();
      end
      up_seen = link_up;

      // credits handed back by the receiving bridge
      begin
        automatic int ret[TYPES];
        ret[PH]  = int'(ret_ph);
        ret[PD]  = int'(ret_pd);
        ret[NPH] = int'(ret_nph);
        ret[NPD] = int'(ret_npd);
        for (int t = 0; t < TYPES; t++) begin
          if (ret[t] == 0) continue;
          if (!link_up && cycle >= down_edge + 2)
            fail($sformatf("link %0d: credit type %0d returned while the link is down", DIR, t));
          rx_returned[t] += ret[t];
          if (rx_returned[t] > rx_consumed[t])
            fail($sformatf(
                 "link %0d: %0d credits of type %0d returned, %0d were used",
                 DIR,
                 rx_returned[t],
                 t,
                 rx_consumed[t]
                 ));
        end
      end

      // a beat from the sending bridge
      if (tx_valid && tx_sop && !link_up && cycle >= down_edge + 2)
        fail($sformatf("link %0d: SOP offered two cycles after the link went down", DIR));
      if (tx_valid && tx_ready) begin
        if (tx_sop) begin
          automatic int need[TYPES];
          if (in_tlp) fail($sformatf("link %0d: SOP inside a TLP", DIR));
          in_tlp = 1'b1;
          beats_seen = 0;
          beats_due = beats_of(tx_hdr);
          if (link_up) begin
            check_header(tx_hdr);
            needs(tx_hdr, need);
            for (int t = 0; t < TYPES; t++) begin
              automatic int modulus = 1 << width_of(t);
              automatic int after = (tx_consumed[t] + need[t]) % modulus;
              if (need[t] == 0) continue;
              if ((presented[t] - after + modulus) % modulus > modulus / 2)
                fail($sformatf(
                     "link %0d: TLP %h sent without credit (type %0d limit %0d used %0d need %0d)",
                     DIR,
                     tx_hdr,
                     t,
                     presented[t],
                     tx_consumed[t],
                     need[t]
                     ));
              tx_consumed[t] = after;
            end
          end
        end
        if (!in_tlp) begin
          fail($sformatf("link %0d: beat without SOP", DIR));
        end else begin
          beats_seen++;
          if (tx_eop != (beats_seen == beats_due))
            fail($sformatf(
                 "link %0d: EOP %0d on beat %0d of %0d", DIR, tx_eop, beats_seen, beats_due));
          if (tx_eop) in_tlp = 1'b0;
        end
        if (link_up) begin
          automatic beat_t b;
          b.due  = cycle + delay;
          b.sop  = tx_sop;
          b.eop  = tx_eop;
          b.hdr  = tx_hdr;
          b.data = tx_data;
          flight.push_back(b);
        end else begin
          link_beats_dropped[DIR]++;
        end
      end
      tx_ready <= !link_up || flight.size() < delay + 4 && rng.chance(link_ready_pct[DIR]);

      // a beat to the receiving bridge, within the credits it has
      rx_valid <= 1'b0;
      if (link_up && flight.size() > 0 && flight[0].due <= cycle) begin
        automatic beat_t b = flight.pop_front();
        if (b.sop) begin
          automatic int need[TYPES];
          automatic int kind = tlp_class(b.hdr);
          needs(b.hdr, need);
          for (int t = 0; t < TYPES; t++) begin
            rx_consumed[t] += need[t];
            if (rx_consumed[t] - rx_returned[t] > initial_credits(t))
              fail(
                  $sformatf(
                  "link %0d: TLP %h delivered beyond the receiver's type %0d credits", DIR, b.hdr, t
                  ));
          end
          if (kind >= 0) link_tlps[DIR][kind]++;
          if (trace) $display("cycle %0d: link %0d delivers %h", cycle, DIR, b.hdr);
        end
        if (hdr_has_data(b.hdr) || !b.sop) link_payload_beats[DIR]++;
        rx_valid <= 1'b1;
        rx_sop   <= b.sop;
        rx_eop   <= b.eop;
        rx_hdr   <= b.hdr;
        rx_data  <= b.data;
      end

      // limits reach the sender half a round trip after the receiver returns credits
      begin
        automatic limits_t now;
        for (int t = 0; t < TYPES; t++)
        now.limit[t] = (initial_credits(t) + rx_returned[t]) % (1 << width_of(t));
        pipe.push_back(now);
        if (!link_up) begin
          pipe.delete();
          for (int t = 0; t < TYPES; t++) presented[t] = initial_credits(t);
        end else if (pipe.size() > delay) begin
          automatic limits_t old = pipe.pop_front();
          if (!link_p_hold[DIR]) begin
            presented[PH] = old.limit[PH];
            presented[PD] = old.limit[PD];
          end
          if (!link_np_hold[DIR]) begin
            presented[NPH] = old.limit[NPH];
            presented[NPD] = old.limit[NPD];
          end
        end
      end
    end
    fc_ph   <= FC_HDR_W'(presented[PH]);
    fc_pd   <= FC_DATA_W'(presented[PD]);
    fc_nph  <= FC_HDR_W'(presented[NPH]);
    fc_npd  <= FC_DATA_W'(presented[NPD]);
    fc_cplh <= '0;
    fc_cpld <= '0;
    fc_inf  <= FC_NUM'(6'b11_0000);
    for (int t = 0; t < TYPES; t++) link_outstanding[DIR][t] = rx_consumed[t] - rx_returned[t];
    link_in_flight[DIR] = flight.size() + int'(in_tlp);
  end

  // a transmit beat holds until taken
  a_tx_held :
  assert property (@(posedge clk) disable iff (!rst_n || !link_up)
      tx_valid && !tx_ready |=> tx_valid && $stable(
      {tx_sop, tx_eop, tx_hdr, tx_data}
  ))
  else fail($sformatf("link %0d: transmit beat changed before it was taken", DIR));

endmodule
