// APB tasks
//
//   apb_access(write, address, write_data, strobes, read_data, slverr)
//   apb_write(address, data, slverr)
//   apb_read(address, data, slverr)
//
// apb_waits holds the access-phase cycles with pready low of the last transfer.
// Transfers run in a server process, as in the JTAG tasks.

integer apb_waits;
integer apb_requests = 0;
integer apb_served = 0;
bit apb_busy = 1'b0;
bit apb_req_write;
logic [11:0] apb_req_address;
logic [31:0] apb_req_data;
logic [3:0] apb_req_strobes;
logic [31:0] apb_rsp_data;
bit apb_rsp_slverr;

task automatic apb_access(input bit write, input [11:0] address, input [31:0] write_data, input [3:0] strobes,
                          output [31:0] read_data, output bit slverr);
  if (LEAN) begin
    fail("APB transfer requested, but the Lean build has no APB");
    read_data = '0;
    slverr = 1'b1;
    return;
  end
  wait (!apb_busy);
  apb_busy = 1'b1;
  apb_req_write = write;
  apb_req_address = address;
  apb_req_data = write_data;
  apb_req_strobes = strobes;
  apb_requests = apb_requests + 1;
  wait (apb_served == apb_requests);
  read_data = apb_rsp_data;
  slverr = apb_rsp_slverr;
  apb_busy = 1'b0;
endtask

initial begin : apb_server
  forever begin
    wait (apb_requests != apb_served);

    // Setup phase, then access phase until pready
    @(negedge clk);
    paddr = apb_req_address;
    pwrite = apb_req_write;
    pwdata = apb_req_data;
    pstrb = apb_req_strobes;
    psel = 1'b1;
    penable = 1'b0;
    @(negedge clk);
    penable = 1'b1;
    apb_waits = 0;
    #1;
    while (pready !== 1'b1) begin
      apb_waits = apb_waits + 1;
      @(negedge clk);
      #1;
    end
    apb_rsp_data = prdata;
    apb_rsp_slverr = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    apb_served = apb_requests;
  end
end

task automatic apb_write(input [11:0] address, input [31:0] data, output bit slverr);
  logic [31:0] unused;
  apb_access(1'b1, address, data, 4'hF, unused, slverr);
endtask

task automatic apb_read(input [11:0] address, output [31:0] data, output bit slverr);
  apb_access(1'b0, address, 32'd0, 4'h0, data, slverr);
endtask
