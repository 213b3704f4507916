// Layout top of the request crossbar with flat ports

module akm_req_xbar_pnr
  import akm_pkg::*;
  import akm_pnr_pkg::*;
(
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  akm_line_req_forward_t [NUM_DEV_PORTS-1:0]                  port_req_forward,
    output logic                  [NUM_DEV_PORTS-1:0]                  port_req_ready,
    input  akm_line_req_forward_t [    NUM_BANKS-1:0]                  host_req_forward,
    output logic                  [    NUM_BANKS-1:0]                  host_req_ready,
    input  akm_line_req_forward_t [    NUM_BANKS-1:0]                  probe_req_forward,
    output logic                  [    NUM_BANKS-1:0]                  probe_req_ready,
    output akm_line_req_forward_t [    NUM_BANKS-1:0]                  bank_req_forward,
    input  logic                  [    NUM_BANKS-1:0]                  bank_req_ready,
    input  logic                  [    NUM_BANKS-1:0][NUM_TENANTS-1:0] bank_tenant_hold,
    input  logic                  [    NUM_BANKS-1:0]                  bank_probe_only
);

  akm_line_req_if port_req_if[NUM_DEV_PORTS] ();
  akm_line_req_if host_req_if[NUM_BANKS] ();
  akm_line_req_if probe_req_if[NUM_BANKS] ();
  akm_line_req_if bank_req_if[NUM_BANKS] ();
  akm_bank_hold_if bank_hold_if[NUM_BANKS] ();

  // Device ports
  for (genvar port = 0; port < NUM_DEV_PORTS; port++) begin : g_port
    assign port_req_if[port].valid = port_req_forward[port].valid;
    assign port_req_if[port].req = port_req_forward[port].req;
    assign port_req_ready[port] = port_req_if[port].ready;
  end

  // Host, probe and bank sides
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    assign host_req_if[bank].valid = host_req_forward[bank].valid;
    assign host_req_if[bank].req = host_req_forward[bank].req;
    assign host_req_ready[bank] = host_req_if[bank].ready;

    assign probe_req_if[bank].valid = probe_req_forward[bank].valid;
    assign probe_req_if[bank].req = probe_req_forward[bank].req;
    assign probe_req_ready[bank] = probe_req_if[bank].ready;

    assign bank_req_forward[bank].valid = bank_req_if[bank].valid;
    assign bank_req_forward[bank].req = bank_req_if[bank].req;
    assign bank_req_if[bank].ready = bank_req_ready[bank];
    assign bank_hold_if[bank].hold = bank_tenant_hold[bank];
    assign bank_hold_if[bank].probe_only = bank_probe_only[bank];
  end

  akm_req_xbar u_req_xbar (
      .clk      (clk),
      .rst_n    (rst_n),
      .port_req (port_req_if),
      .host_req (host_req_if),
      .probe_req(probe_req_if),
      .bank_req (bank_req_if),
      .bank_hold(bank_hold_if)
  );

endmodule
