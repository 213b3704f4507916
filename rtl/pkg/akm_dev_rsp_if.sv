// One bank's returns into every device port; space was reserved at issue
interface akm_dev_rsp_if;
  import akm_pkg::*;

  logic [NUM_DEV_PORTS-1:0] rd_valid;
  akm_rd_rsp_t rd[NUM_DEV_PORTS];
  logic [NUM_DEV_PORTS-1:0] wr_valid;
  akm_wr_rsp_t wr[NUM_DEV_PORTS];

  modport bank(output rd_valid, output rd, output wr_valid, output wr);
  modport port(input rd_valid, input rd, input wr_valid, input wr);
endinterface
