// Frame of every HBM access, for the accessed-bit cache
interface akm_accessed_if;
  import akm_pkg::*;

  logic valid;
  logic [FRAME_W-1:0] frame;

  modport lane(output valid, output frame);
  modport alloc(input valid, input frame);
endinterface
