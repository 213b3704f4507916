// Layout top of the ingress regulator with flat ports

module akm_ingress_regulator_pnr
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  akm_cfg_t                                  cfg,
    input  akm_line_req_forward_t [NUM_DEV_PORTS-1:0] in_forward,
    output logic                  [NUM_DEV_PORTS-1:0] in_ready,
    output akm_line_req_forward_t [NUM_DEV_PORTS-1:0] out_forward,
    input  logic                  [NUM_DEV_PORTS-1:0] out_ready
);

  akm_cfg_if cfg_if ();
  akm_line_req_if in_if[NUM_DEV_PORTS] ();
  akm_line_req_if out_if[NUM_DEV_PORTS] ();

  assign cfg_if.cfg = cfg;

  // Device ports
  for (genvar port = 0; port < NUM_DEV_PORTS; port++) begin : g_port
    assign in_if[port].valid = in_forward[port].valid;
    assign in_if[port].req = in_forward[port].req;
    assign in_ready[port] = in_if[port].ready;

    assign out_forward[port].valid = out_if[port].valid;
    assign out_forward[port].req = out_if[port].req;
    assign out_if[port].ready = out_ready[port];
  end

  akm_ingress_regulator u_regulator (
      .clk     (clk),
      .rst_n   (rst_n),
      .cfg     (cfg_if),
      .port_in (in_if),
      .port_out(out_if)
  );

endmodule
