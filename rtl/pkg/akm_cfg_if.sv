// Configuration from control to every unit
interface akm_cfg_if;
  import akm_pkg::*;

  akm_cfg_t cfg;

  modport ctrl(output cfg);
  modport unit(input cfg);
endinterface
