// Segment map parser for arriving data cells
//
// We walk the segment headers of a cell from first_seg by their padded lengths, one header per stage,
// so each stage has a single byte-offset read and a short add. The four stages move together on
// advance. A header is good when it fits in the payload, carries the mark and a length of 64 to 9,216
// bytes. The first bad header stops the walk and its offset is kept where the next good one would have
// gone. A cell len or first_seg off the dword grid breaks the whole cell.
module bcf_egr_segparse
  import bcf_pkg::*;
  import bcf_egr_pkg::*;
#(
    parameter type tag_t = logic
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic                    in_valid,
    input tag_t                    in_tag,
    input logic [PAYLOAD_BITS-1:0] in_payload,
    input logic [   PAYLOAD_W-1:0] in_len,
    input logic [   PAYLOAD_W-1:0] in_first_seg,

    output logic        out_valid,
    output tag_t        out_tag,
    output bcf_segmap_t out_segmap
);

  localparam int unsigned STAGES = SEGS_PER_CELL;
  localparam int unsigned NEXT_W = LEN_W + 1;

  typedef struct packed {
    logic                 walking;
    logic [PAYLOAD_W-1:0] offset;
    bcf_segmap_t          segmap;
  } walk_t;

  // Stage registers; the payload is kept only while a later stage still reads it
  logic  [  STAGES:0]                   valid;
  tag_t  [  STAGES:0]                   tag;
  walk_t [  STAGES:0]                   walk;
  logic  [STAGES-1:0][PAYLOAD_BITS-1:0] payload;
  walk_t [STAGES-1:0]                   stepped;

  assign valid[0] = in_valid;
  assign tag[0] = in_tag;
  assign payload[0] = in_payload;

  // Dword grid
  logic off_grid;

  assign off_grid = in_len[1:0] != '0 || in_first_seg != SEG_NONE && in_first_seg[1:0] != '0;

  always_comb begin
    walk[0]                = '0;
    walk[0].walking        = in_first_seg != SEG_NONE && !off_grid;
    walk[0].offset         = in_first_seg;
    walk[0].segmap.len     = in_len;
    walk[0].segmap.offset  = '0;
    walk[0].segmap.pkt_len = '0;
    walk[0].segmap.bad     = off_grid;
  end

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    bcf_seg_hdr_t                 header;
    logic         [   NEXT_W-1:0] padded;
    logic         [   NEXT_W-1:0] next;
    logic                         fits;
    logic                         good;
    logic         [PAYLOAD_W-1:0] bad_offset;

    // One header step
    assign header = bcf_seg_hdr_t'(32'(payload[stage] >> (32'(walk[stage].offset) * 8)));
    assign fits = NEXT_W'(walk[stage].offset) + NEXT_W'(SEG_HDR_BYTES) <= NEXT_W'(walk[stage].segmap.len);
    assign good = fits && header.mark == SEG_MARK && 32'(header.len) >= PKT_MIN &&
        32'(header.len) <= PKT_MAX;
    assign padded = NEXT_W'({header.len[LEN_W-1:2] + (LEN_W - 2)'(header.len[1:0] != '0), 2'b00});
    assign next = NEXT_W'(walk[stage].offset) + NEXT_W'(SEG_HDR_BYTES) + padded;

    // A first_seg past the payload breaks the whole cell
    assign bad_offset = stage == 0 && !fits ? '0 : walk[stage].offset;

    always_comb begin
      stepped[stage] = walk[stage];
      if (walk[stage].walking) begin
        stepped[stage].segmap.offset[stage] = good ? walk[stage].offset : bad_offset;
        if (good) begin
          stepped[stage].segmap.pkt_len[stage] = header.len;
          stepped[stage].segmap.count = 3'(stage + 1);
          stepped[stage].walking = next < NEXT_W'(walk[stage].segmap.len);
          stepped[stage].offset = PAYLOAD_W'(next);
        end else begin
          stepped[stage].segmap.bad = 1'b1;
          stepped[stage].walking = 1'b0;
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid[stage+1] <= 1'b0;
      end else if (advance) begin
        valid[stage+1] <= valid[stage];
      end
    end

    always_ff @(posedge clk) begin
      if (advance) begin
        tag[stage+1]  <= tag[stage];
        walk[stage+1] <= stepped[stage];
      end
    end

    if (stage + 1 < STAGES) begin : g_payload
      always_ff @(posedge clk) begin
        if (advance) begin
          payload[stage+1] <= payload[stage];
        end
      end
    end
  end

  assign out_valid  = valid[STAGES];
  assign out_tag    = tag[STAGES];
  assign out_segmap = walk[STAGES].segmap;

  // Assertions
`ifndef SYNTHESIS
  // Four good headers of at least 68 bytes never leave room for a fifth
  walk_ends_in_four :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !walk[STAGES].walking);
  count_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> 32'(out_segmap.count) <= SEGS_PER_CELL);
`endif

endmodule
