`include "kmr_defs.vh"

module kmr_apb_driver #(
    parameter int TIMEOUT = 1000
) (
    input logic clk,
    input logic rst,

    output logic                       m_apb_psel,
    output logic                       m_apb_penable,
    output logic                       m_apb_pwrite,
    output logic [`KMR_APB_ADDR_W-1:0] m_apb_paddr,
    output logic [`KMR_APB_DATA_W-1:0] m_apb_pwdata,
    output logic [                3:0] m_apb_pstrb,
    output logic [                2:0] m_apb_pprot,
    input  logic                       m_apb_pready,
    input  logic [`KMR_APB_DATA_W-1:0] m_apb_prdata,
    input  logic                       m_apb_pslverr
);

  longint transfers;
  longint errors;
  longint wait_cycles;
  bit busy;

  initial begin
    transfers = 0;
    errors = 0;
    wait_cycles = 0;
    busy = 1'b0;
    m_apb_psel = 1'b0;
    m_apb_penable = 1'b0;
    m_apb_pwrite = 1'b0;
    m_apb_paddr = '0;
    m_apb_pwdata = '0;
    m_apb_pstrb = '0;
    m_apb_pprot = '0;
  end

  function automatic void fail(string text);
    $display("TEST FAILED: apb: %s", text);
    $fatal(1);
  endfunction

  // Outputs change at rising edges and inputs are sampled at falling edges, so a slave with a
  // combinational pready is seen correctly.
  task automatic transfer(input bit write, input bit [`KMR_APB_ADDR_W-1:0] address,
                          input bit [`KMR_APB_DATA_W-1:0] write_data, input bit [3:0] strobe,
                          output bit [`KMR_APB_DATA_W-1:0] read_data, output bit error);
    int waited = 0;
    while (busy) @(posedge clk);
    busy = 1'b1;

    // setup
    @(posedge clk);
    m_apb_psel <= 1'b1;
    m_apb_penable <= 1'b0;
    m_apb_pwrite <= write;
    m_apb_paddr <= address;
    m_apb_pwdata <= write ? write_data : '0;
    m_apb_pstrb <= write ? strobe : 4'b0000;
    m_apb_pprot <= 3'b000;

    // access
    @(posedge clk);
    m_apb_penable <= 1'b1;
    do begin
      @(negedge clk);
      if (rst) fail($sformatf("reset during the transfer to %h", address));
      if (++waited > TIMEOUT)
        fail($sformatf("no pready within %0d cycles for %h", TIMEOUT, address));
    end while (!m_apb_pready);
    read_data = m_apb_prdata;
    error = m_apb_pslverr;
    wait_cycles += longint'(waited) - 1;
    transfers++;
    if (error) errors++;

    @(posedge clk);
    m_apb_psel <= 1'b0;
    m_apb_penable <= 1'b0;
    m_apb_pwrite <= 1'b0;
    busy = 1'b0;
  endtask

  task automatic write(input bit [`KMR_APB_ADDR_W-1:0] address,
                       input bit [`KMR_APB_DATA_W-1:0] data, input bit expect_error = 1'b0,
                       input bit [3:0] strobe = 4'hf);
    bit [`KMR_APB_DATA_W-1:0] unused;
    bit error;
    transfer(1'b1, address, data, strobe, unused, error);
    if (error != expect_error)
      fail(
          $sformatf(
          "write of %h to %h returned pslverr %0d, expected %0d", data, address, error, expect_error
          ));
  endtask

  task automatic read(input bit [`KMR_APB_ADDR_W-1:0] address,
                      output bit [`KMR_APB_DATA_W-1:0] data, input bit expect_error = 1'b0);
    bit error;
    transfer(1'b0, address, '0, 4'h0, data, error);
    if (error != expect_error)
      fail($sformatf("read of %h returned pslverr %0d, expected %0d", address, error, expect_error
           ));
  endtask

  task automatic read_expect(input bit [`KMR_APB_ADDR_W-1:0] address,
                             input bit [`KMR_APB_DATA_W-1:0] expected,
                             input bit [`KMR_APB_DATA_W-1:0] mask = '1);
    bit [`KMR_APB_DATA_W-1:0] data;
    read(address, data);
    if ((data & mask) != (expected & mask))
      fail($sformatf(
           "read of %h returned %h, expected %h under mask %h", address, data, expected, mask));
  endtask

endmodule
