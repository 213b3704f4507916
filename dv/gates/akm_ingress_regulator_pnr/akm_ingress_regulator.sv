// Regulator ports around the synthesized netlist of its layout wrapper
module akm_ingress_regulator
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    akm_cfg_if.unit cfg,
    akm_line_req_if.dst port_in[NUM_DEV_PORTS],
    akm_line_req_if.src port_out[NUM_DEV_PORTS]
);

  akm_line_req_forward_t [NUM_DEV_PORTS-1:0] in_forward;
  logic [NUM_DEV_PORTS-1:0] in_ready;
  akm_line_req_forward_t [NUM_DEV_PORTS-1:0] out_forward;
  logic [NUM_DEV_PORTS-1:0] out_ready;

  for (genvar port = 0; port < NUM_DEV_PORTS; port++) begin : g_port
    assign in_forward[port].valid = port_in[port].valid;
    assign in_forward[port].req = port_in[port].req;
    assign port_in[port].ready = in_ready[port];

    assign port_out[port].valid = out_forward[port].valid;
    assign port_out[port].req = out_forward[port].req;
    assign out_ready[port] = port_out[port].ready;
  end

  akm_ingress_regulator_pnr u_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg.cfg),
      .in_forward (in_forward),
      .in_ready   (in_ready),
      .out_forward(out_forward),
      .out_ready  (out_ready)
  );

endmodule
