// Wrapper serial port network

module wm_wsp_net #(
    parameter integer NC = 4
) (
    input           tck,
    input           trst_n,
    input           tap_own_wir,
    input           tap_own_wdr,
    input           tap_own_xfr,
    input           tap_capture_dr,
    input           tap_shift_dr,
    input           tap_update_dr,
    input  [NC-1:0] tap_segsel,
    input           tdi,
    output          chain_tdo,
    input  [NC-1:0] wsp_selectwir,
    input  [NC-1:0] wsp_shiftwr,
    input  [NC-1:0] wsp_capturewr,
    input  [NC-1:0] wsp_updatewr,
    input  [NC-1:0] wsp_transferdr,
    input  [NC-1:0] wsp_wsi,
    output [NC-1:0] wsp_wso,
    output [NC-1:0] wr_selectwir,
    output [NC-1:0] wr_shiftwr,
    output [NC-1:0] wr_capturewr,
    output [NC-1:0] wr_updatewr,
    output [NC-1:0] wr_transferdr,
    output [NC-1:0] wr_wsi,
    input  [NC-1:0] wr_wso
);

  wire          net_private = tap_own_wir | tap_own_wdr | tap_own_xfr;
  wire [NC-1:0] net_owned = tap_segsel & {NC{net_private}};
  wire          net_any_selected = |tap_segsel;

  // TAP-side controls of an owned wrapper
  wire          net_tap_capture = tap_capture_dr & ~tap_own_xfr;
  wire          net_tap_transfer = tap_capture_dr & tap_own_xfr;

  // Chain selected wrappers from TDI down to the lowest cluster.
  // net_link[c] is the serial data leaving cluster c towards TDO.
  wire [  NC:0] net_link;
  assign net_link[NC] = tdi;

  genvar c;
  generate
    for (c = 0; c < NC; c = c + 1) begin : g_cluster
      assign net_link[c]      = tap_segsel[c] ? wr_wso[c] : net_link[c+1];

      assign wr_selectwir[c]  = net_owned[c] ? tap_own_wir : wsp_selectwir[c];
      assign wr_shiftwr[c]    = net_owned[c] ? tap_shift_dr : wsp_shiftwr[c];
      assign wr_capturewr[c]  = net_owned[c] ? net_tap_capture : wsp_capturewr[c];
      assign wr_updatewr[c]   = net_owned[c] ? tap_update_dr : wsp_updatewr[c];
      assign wr_transferdr[c] = net_owned[c] ? net_tap_transfer : wsp_transferdr[c];
      assign wr_wsi[c]        = net_owned[c] ? net_link[c+1] : wsp_wsi[c];
    end
  endgenerate

  assign wsp_wso = wr_wso;

  // Bypass the chain when no cluster is selected
  reg net_bypass_q;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      net_bypass_q <= 1'b0;
    end else if (tap_capture_dr) begin
      net_bypass_q <= 1'b0;
    end else if (tap_shift_dr) begin
      net_bypass_q <= tdi;
    end
  end

  assign chain_tdo = net_any_selected ? net_link[0] : net_bypass_q;

endmodule
