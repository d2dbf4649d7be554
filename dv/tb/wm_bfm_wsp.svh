// WSP tasks, one external wrapper serial port per cluster
//
//   wsp_step(cluster, selectwir, shiftwr, capturewr, updatewr, transferdr, wsi_value, wso_value)
//   wsp_idle(cluster, cycles)
//   wsp_wir(cluster, instruction, captured)
//   wsp_dr(cluster, length, data_in, data_out, capture, update)
//   wsp_transfer(cluster)
//   wsp_regacc_select(cluster)
//   wdr_request(write, word, data)                      function, the 44-bit request
//   wdr_scan(path, cluster, request, update, captured)
//   wdr_access(path, cluster, write, word, write_data, read_data, error)
//   reg_access(path, cluster, write, word, write_data, read_data, error)
//
// path is PATH_APB, PATH_TAP or PATH_WSP. wdr_access and reg_access over the TAP
// expect tap_regacc_select(cluster) first, over a WSP wsp_regacc_select(cluster).
// The TAP cannot leave a scan without Update-DR, so the scan that collects a
// TAP result issues a read of ID.
//
// WSO is sampled in the middle of the low phase of tck, which serves a WSO
// retimed to either edge. Update edges are recorded with mark_update(). Scans
// and register accesses run in server processes, as in the JTAG tasks; each
// cluster's WSP has its own server, and reg_access calls are served one at a
// time.

localparam integer WSP_MAX = 1024;
localparam integer WSP_OP_WIR = 0;
localparam integer WSP_OP_DR = 1;
localparam integer WSP_OP_TRANSFER = 2;
localparam integer WSP_OP_IDLE = 3;

localparam integer PATH_APB = 0;
localparam integer PATH_TAP = 1;
localparam integer PATH_WSP = 2;
localparam integer WDR_IDLE = 6;
localparam integer WDR_REFUSED_POS = 34;
localparam integer WDR_TRIES = 8;

integer wsp_requests[0:MAX_CLUSTERS-1] = '{default: 0};
integer wsp_served[0:MAX_CLUSTERS-1] = '{default: 0};
bit wsp_busy[0:MAX_CLUSTERS-1] = '{default: 1'b0};
integer wsp_changes = 0;
integer wsp_op[0:MAX_CLUSTERS-1];
integer wsp_length[0:MAX_CLUSTERS-1];
bit wsp_capture[0:MAX_CLUSTERS-1];
bit wsp_update[0:MAX_CLUSTERS-1];
logic [WSP_MAX-1:0] wsp_in[0:MAX_CLUSTERS-1];
logic [WSP_MAX-1:0] wsp_out[0:MAX_CLUSTERS-1];

task automatic wsp_step(input integer c, input bit selectwir, input bit shiftwr, input bit capturewr,
                        input bit updatewr, input bit transferdr, input bit wsi_value, output bit wso_value);
  @(negedge tck);
  wsp_selectwir[c] = selectwir;
  wsp_shiftwr[c] = shiftwr;
  wsp_capturewr[c] = capturewr;
  wsp_updatewr[c] = updatewr;
  wsp_transferdr[c] = transferdr;
  wsp_wsi[c] = wsi_value;
  #(TCK_HALF / 2);
  wso_value = wsp_wso[c];
  @(posedge tck);
endtask

task automatic wsp_release(input integer c);
  @(negedge tck);
  wsp_selectwir[c] = 1'b0;
  wsp_shiftwr[c] = 1'b0;
  wsp_capturewr[c] = 1'b0;
  wsp_updatewr[c] = 1'b0;
  wsp_transferdr[c] = 1'b0;
  wsp_wsi[c] = 1'b0;
endtask

task automatic wsp_call(input integer c, input integer op, input integer length, input [WSP_MAX-1:0] data_in,
                        input bit capture, input bit update, output [WSP_MAX-1:0] data_out);
  // Wait on the shared change count instead of on wsp_busy[c] and wsp_served[c]. Verilator
  // copies this task into every caller, and a wait on an expression of the copy's own c gives
  // each copy a trigger of its own that the scheduler then evaluates at every time step.
  while (wsp_busy[c]) @(wsp_changes);
  wsp_busy[c] = 1'b1;
  wsp_op[c] = op;
  wsp_length[c] = length;
  wsp_in[c] = data_in;
  wsp_capture[c] = capture;
  wsp_update[c] = update;
  wsp_requests[c] = wsp_requests[c] + 1;
  while (wsp_served[c] != wsp_requests[c]) @(wsp_changes);
  data_out = wsp_out[c];
  wsp_busy[c] = 1'b0;
  wsp_changes = wsp_changes + 1;
endtask

genvar wsp_index;
generate
  for (wsp_index = 0; wsp_index < NC; wsp_index = wsp_index + 1) begin : g_wsp_server
    initial begin : server
      localparam integer C = wsp_index;
      bit unused;
      integer i;
      forever begin
        wait (wsp_requests[C] != wsp_served[C]);
        wsp_out[C] = '0;
        case (wsp_op[C])
          WSP_OP_WIR: begin
            wsp_step(C, 1'b1, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, unused);
            for (i = 0; i < WIR_W; i = i + 1) wsp_step(C, 1'b1, 1'b1, 1'b0, 1'b0, 1'b0, wsp_in[C][i], wsp_out[C][i]);
            wsp_step(C, 1'b1, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, unused);
            mark_update();
          end
          WSP_OP_DR: begin
            if (wsp_capture[C]) wsp_step(C, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, unused);
            for (i = 0; i < wsp_length[C]; i = i + 1)
              wsp_step(C, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, wsp_in[C][i], wsp_out[C][i]);
            if (wsp_update[C]) begin
              wsp_step(C, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, unused);
              mark_update();
            end
          end
          WSP_OP_TRANSFER: wsp_step(C, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, unused);
          default: repeat (wsp_length[C]) wsp_step(C, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, unused);
        endcase
        wsp_release(C);
        wsp_served[C] = wsp_requests[C];
        wsp_changes = wsp_changes + 1;
      end
    end
  end
endgenerate

task automatic wsp_idle(input integer c, input integer cycles);
  logic [WSP_MAX-1:0] unused;
  wsp_call(c, WSP_OP_IDLE, cycles, '0, 1'b0, 1'b0, unused);
endtask

task automatic wsp_wir(input integer c, input [WIR_W-1:0] instruction, output [WIR_W-1:0] captured);
  logic [WSP_MAX-1:0] out;
  wsp_call(c, WSP_OP_WIR, WIR_W, {{(WSP_MAX - WIR_W) {1'b0}}, instruction}, 1'b0, 1'b0, out);
  captured = out[WIR_W-1:0];
endtask

task automatic wsp_dr(input integer c, input integer length, input [WSP_MAX-1:0] data_in,
                      output [WSP_MAX-1:0] data_out, input bit capture, input bit update);
  wsp_call(c, WSP_OP_DR, length, data_in, capture, update, data_out);
endtask

task automatic wsp_transfer(input integer c);
  logic [WSP_MAX-1:0] unused;
  wsp_call(c, WSP_OP_TRANSFER, 0, '0, 1'b0, 1'b0, unused);
endtask

task automatic wsp_regacc_select(input integer c);
  logic [WIR_W-1:0] captured;
  wsp_wir(c, WIR_REGACC, captured);
endtask

// Register access through WDR_REG

function automatic [WDR_REG_W-1:0] wdr_request(input bit write, input [REG_ADDR_W-1:0] word, input [31:0] data);
  wdr_request = '0;
  wdr_request[WDR_DATA_LSB+:REG_DATA_W] = data;
  wdr_request[WDR_ADDR_LSB+:REG_ADDR_W] = word;
  wdr_request[WDR_WRITE_BIT] = write;
endfunction

function automatic string path_name(input integer path);
  path_name = path == PATH_APB ? "APB" : path == PATH_TAP ? "TAP" : "WSP";
endfunction

task automatic wdr_idle(input integer path, input integer c, input integer cycles);
  if (path == PATH_TAP) jtag_idle(cycles);
  else wsp_idle(c, cycles);
endtask

task automatic wdr_scan(input integer path, input integer c, input [WDR_REG_W-1:0] request, input bit update,
                        output [WDR_REG_W-1:0] captured);
  logic [JTAG_MAX-1:0] out;
  if (path == PATH_TAP) jtag_dr(WDR_REG_W, {{(JTAG_MAX - WDR_REG_W) {1'b0}}, request}, out);
  else wsp_dr(c, WDR_REG_W, {{(WSP_MAX - WDR_REG_W) {1'b0}}, request}, out, 1'b1, update);
  captured = out[WDR_REG_W-1:0];
endtask

integer reg_requests = 0;
integer reg_served = 0;
bit reg_busy = 1'b0;
integer reg_path;
integer reg_cluster;
bit reg_write_flag;
logic [REG_ADDR_W-1:0] reg_word;
logic [31:0] reg_wdata;
logic [31:0] reg_rdata;
bit reg_error;

task automatic reg_access(input integer path, input integer c, input bit write, input [REG_ADDR_W-1:0] word,
                          input [31:0] write_data, output [31:0] read_data, output bit error);
  wait (!reg_busy);
  reg_busy = 1'b1;
  reg_path = path;
  reg_cluster = c;
  reg_write_flag = write;
  reg_word = word;
  reg_wdata = write_data;
  reg_requests = reg_requests + 1;
  wait (reg_served == reg_requests);
  read_data = reg_rdata;
  error = reg_error;
  reg_busy = 1'b0;
endtask

task automatic wdr_access(input integer path, input integer c, input bit write, input [REG_ADDR_W-1:0] word,
                          input [31:0] write_data, output [31:0] read_data, output bit error);
  reg_access(path, c, write, word, write_data, read_data, error);
endtask

initial begin : reg_server
  logic [WDR_REG_W-1:0] captured;
  integer tries;
  forever begin
    wait (reg_requests != reg_served);
    if (reg_path == PATH_APB) begin
      apb_access(reg_write_flag, {reg_word, 2'b00}, reg_wdata, reg_write_flag ? 4'hF : 4'h0, reg_rdata, reg_error);
      if (reg_write_flag) reg_rdata = '0;
    end else begin
      // Issue the request, retrying while a previous access is pending
      tries = 0;
      captured = '0;
      while (!captured[WDR_CAPTURED_BIT] && tries < WDR_TRIES) begin
        if (tries > 0) wdr_idle(reg_path, reg_cluster, WDR_IDLE);
        wdr_scan(reg_path, reg_cluster, wdr_request(reg_write_flag, reg_word, reg_wdata), 1'b1, captured);
        tries = tries + 1;
      end
      if (!captured[WDR_CAPTURED_BIT])
        fail($sformatf("%s WDR_REG of cluster %0d busy for %0d scans", path_name(reg_path), reg_cluster, tries));
      wdr_idle(reg_path, reg_cluster, WDR_IDLE);

      // Collect the result
      tries = 0;
      captured = '0;
      while (!captured[WDR_CAPTURED_BIT] && tries < WDR_TRIES) begin
        if (tries > 0) wdr_idle(reg_path, reg_cluster, WDR_IDLE);
        wdr_scan(reg_path, reg_cluster, wdr_request(1'b0, REG_ID, 32'd0), reg_path == PATH_TAP, captured);
        tries = tries + 1;
      end
      if (!captured[WDR_CAPTURED_BIT])
        fail($sformatf("%s WDR_REG of cluster %0d gave no result in %0d scans", path_name(reg_path), reg_cluster, tries));
      if (captured[WDR_REG_W-1:WDR_REFUSED_BIT+1] != '0)
        fail($sformatf("%s WDR_REG of cluster %0d captured %h above REFUSED, expected 0", path_name(reg_path),
                       reg_cluster, captured[WDR_REG_W-1:WDR_REFUSED_BIT+1]));
      // Only the TAP's collecting scans update, so only a refused one of those sets REFUSED
      if (captured[WDR_REFUSED_BIT] !== (reg_path == PATH_TAP && tries > 1))
        fail($sformatf("%s WDR_REG of cluster %0d captured REFUSED %0b after %0d scans", path_name(reg_path),
                       reg_cluster, captured[WDR_REFUSED_BIT], tries));
      reg_rdata = captured[WDR_DATA_LSB+:REG_DATA_W];
      reg_error = captured[WDR_ERROR_BIT];
      if (reg_path == PATH_TAP) jtag_idle(WDR_IDLE);
    end
    reg_served = reg_requests;
  end
end
