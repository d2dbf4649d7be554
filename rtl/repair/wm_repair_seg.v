// Repair chain segment

module wm_repair_seg #(
    parameter integer             WIDTH      = 44,
    parameter         [WIDTH-1:0] VALID_MASK = {WIDTH{1'b0}}
) (
    input              clk,
    input              rst_n,
    input              in_ring,
    input              link_in,
    output             link_out,
    output [WIDTH-1:0] seg
);

  wire             seg_gclk;
  wire [WIDTH-1:0] seg_stored;
  wire [WIDTH-1:0] seg_next = {link_in, seg_stored[WIDTH-1:1]};

  // Hold the segment by its clock
  wm_clk_gate u_gate (
      .clk    (clk),
      .en     (in_ring),
      .test_en(1'b0),
      .gclk   (seg_gclk)
  );

  // Reset the VALID bits only
  // The other bits clear in the rotation that follows reset, and the macro ignores them while
  // VALID is low.
  genvar b;
  generate
    for (b = 0; b < WIDTH; b = b + 1) begin : g_bit
      reg bit_q;

      if (VALID_MASK[b]) begin : g_valid
        always @(posedge seg_gclk or negedge rst_n) begin
          if (!rst_n) begin
            bit_q <= 1'b0;
          end else begin
            bit_q <= seg_next[b];
          end
        end
      end else begin : g_field
        always @(posedge seg_gclk) begin
          bit_q <= seg_next[b];
        end
      end

      assign seg_stored[b] = bit_q;
    end
  endgenerate

  assign seg      = seg_stored;

  // Bypass a segment left out of the ring
  assign link_out = in_ring ? seg_stored[0] : link_in;

endmodule
