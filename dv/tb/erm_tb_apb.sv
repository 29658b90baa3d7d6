// APB4 requester with PSLVERR checking

module erm_tb_apb (
    input  logic          clk,
    input  longint        cycle,
    output logic          psel,
    output logic          penable,
    output logic          pwrite,
    output logic   [11:0] paddr,
    output logic   [31:0] pwdata,
    output logic   [ 3:0] pstrb,
    output logic   [ 2:0] pprot,
    input  logic   [31:0] prdata,
    input  logic          pready,
    input  logic          pslverr
);

  // The completer has no wait states, so a few cycles is already a hang
  localparam int WAIT_LIMIT = 16;

  int errors;
  int transfers;

  initial begin
    errors = 0;
    transfers = 0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // One transfer from the next edge on, returns with the access complete
  task automatic transfer(input bit is_write, input logic [11:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, input logic [2:0] prot, input bit expect_error,
                          output logic [31:0] rdata);
    int waited;
    @(posedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= is_write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= is_write ? strb : 4'h0;
    pprot <= prot;

    @(posedge clk);
    penable <= 1'b1;

    waited = 0;
    @(posedge clk);
    while (pready !== 1'b1 && waited < WAIT_LIMIT) begin
      waited++;
      @(posedge clk);
    end
    transfers++;
    rdata = prdata;
    psel <= 1'b0;
    penable <= 1'b0;
    pwrite <= 1'b0;

    if (pready !== 1'b1) begin
      $display("ERROR: cycle %0d: APB %s 0x%03h got no PREADY", cycle, is_write ? "write" : "read",
               addr);
      errors++;
    end else if (waited != 0) begin
      $display("ERROR: cycle %0d: APB access to 0x%03h took %0d wait states", cycle, addr, waited);
      errors++;
    end
    if (pready === 1'b1 && pslverr !== expect_error) begin
      $display("ERROR: cycle %0d: APB %s 0x%03h PSLVERR %b, expected %b", cycle,
               is_write ? "write" : "read", addr, pslverr, expect_error);
      errors++;
    end
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] wdata,
                       input bit expect_error = 1'b0);
    logic [31:0] unused;
    transfer(1'b1, addr, wdata, 4'hF, 3'b000, expect_error, unused);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] rdata,
                      input bit expect_error = 1'b0);
    transfer(1'b0, addr, 32'h0, 4'h0, 3'b000, expect_error, rdata);
  endtask

endmodule
