// Frame of every HBM access, for the accessed-bit cache
interface akm_accessed_if;
  import akm_pkg::*;

  logic valid;
  logic ready;
  logic [FRAME_W-1:0] frame;

  modport lane(output valid, input ready, output frame);
  modport alloc(input valid, output ready, input frame);
endinterface
