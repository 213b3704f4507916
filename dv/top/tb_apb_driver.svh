// APB3 master for register tests

typedef struct {
  bit write;
  logic [APB_ADDR_W-1:0] addr;
  logic [APB_DATA_W-1:0] wdata;
  logic [APB_DATA_W-1:0] rdata;
  bit slverr;
} tb_apb_op_t;

class tb_apb_driver;
  virtual tb_apb_if vif;

  function new(virtual tb_apb_if vif);
    this.vif = vif;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
    vif.pwrite <= 1'b0;
    vif.paddr <= '0;
    vif.pwdata <= '0;
  endfunction

  task automatic access (input bit write, input logic [APB_ADDR_W-1:0] addr,
                         input logic [APB_DATA_W-1:0] wdata, output logic [APB_DATA_W-1:0] rdata,
                         output bit slverr);
    int unsigned waits = 0;
    @(posedge vif.clk);
    vif.psel <= 1'b1;
    vif.penable <= 1'b0;
    vif.pwrite <= write;
    vif.paddr <= addr;
    vif.pwdata <= wdata;
    @(posedge vif.clk);
    vif.penable <= 1'b1;
    do begin
      @(posedge vif.clk);
      waits++;
    end while (!vif.pready && waits < 64);
    if (!vif.pready) tb_log::error($sformatf("APB access to %h never completed", addr));
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  // Transfers back to back, each setup phase right after the previous access phase
  task automatic burst(ref tb_apb_op_t ops[$]);
    @(posedge vif.clk);
    foreach (ops[i]) begin
      int unsigned waits;
      waits = 0;
      vif.psel <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite <= ops[i].write;
      vif.paddr <= ops[i].addr;
      vif.pwdata <= ops[i].wdata;
      @(posedge vif.clk);
      vif.penable <= 1'b1;
      do begin
        @(posedge vif.clk);
        waits++;
      end while (!vif.pready && waits < 64);
      if (!vif.pready) tb_log::error($sformatf("APB access to %h never completed", ops[i].addr));
      ops[i].rdata  = vif.prdata;
      ops[i].slverr = vif.pslverr;
    end
    vif.psel <= 1'b0;
    vif.penable <= 1'b0;
  endtask

  task automatic write(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] data);
    logic [APB_DATA_W-1:0] unused;
    bit slverr;
    access (1, addr, data, unused, slverr);
    tb_log::check(!slverr, $sformatf("APB write to %h got PSLVERR", addr));
  endtask

  task automatic read(input logic [APB_ADDR_W-1:0] addr, output logic [APB_DATA_W-1:0] data);
    bit slverr;
    access (0, addr, '0, data, slverr);
    tb_log::check(!slverr, $sformatf("APB read of %h got PSLVERR", addr));
  endtask

  task automatic expect_reg(input logic [APB_ADDR_W-1:0] addr, input logic [APB_DATA_W-1:0] want,
                            input string name);
    logic [APB_DATA_W-1:0] data;
    read(addr, data);
    tb_log::check(data == want, $sformatf("%s (%h) reads %h, want %h", name, addr, data, want));
  endtask
endclass
