// DLLP store pick port, used at the last transmit stage
interface ptm_pick_if;
  // avail, dllp and ofc describe the oldest waiting entry; pick empties it in that cycle.
  logic        avail;
  logic [31:0] dllp;
  logic        ofc;
  logic        pick;

  modport store(output avail, dllp, ofc, input pick);
  modport picker(input avail, dllp, ofc, output pick);
  modport waiting(input avail);
  modport mon(input avail, dllp, ofc, pick);
endinterface
