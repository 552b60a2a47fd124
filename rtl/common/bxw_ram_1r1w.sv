module bxw_ram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned Lanes = 1,
    localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned LaneWidth = Width / Lanes
) (
    input  logic                  clk_i,
    input  logic                  re_i,
    input  logic [IndexWidth-1:0] raddr_i,
    output logic [     Width-1:0] rdata_o,
    input  logic                  we_i,
    input  logic [     Lanes-1:0] lane_we_i,
    input  logic [IndexWidth-1:0] waddr_i,
    input  logic [     Width-1:0] wdata_i
);

  localparam int unsigned FlopLimitBits = 4096;

  // asap7 fakeregfile shapes, lanes through the bit write mask. The 128x64
  // shape is left out: its M4 supply rails end 48 nm from its edges, next to
  // its pins, and the router leaves spacing violations wherever it is placed.
  localparam int unsigned Shapes = 2;
  localparam int unsigned ShapeDepth[Shapes] = '{32, 64};
  localparam int unsigned ShapeWidth[Shapes] = '{46, 64};

  // take the fewest macros among shapes that use at least three quarters of
  // their bits, or the fewest wasted bits when no shape does
  function automatic int unsigned pick_shape();
    longint unsigned needed_bits;
    longint unsigned best_bits;
    int unsigned best_tiles;
    int unsigned best;
    bit best_dense;
    needed_bits = longint'(Depth) * Width;
    best = 0;
    best_bits = '1;
    best_tiles = '1;
    best_dense = 1'b0;
    for (int unsigned shape = 0; shape < Shapes; shape++) begin
      int unsigned tiles;
      longint unsigned bits;
      bit dense;
      tiles = ((Depth + ShapeDepth[shape] - 1) / ShapeDepth[shape]) *
          ((Width + ShapeWidth[shape] - 1) / ShapeWidth[shape]);
      bits = longint'(tiles) * ShapeDepth[shape] * ShapeWidth[shape];
      dense = (bits * 3 <= needed_bits * 4);
      if ((dense && !best_dense) ||
          (dense && (tiles < best_tiles || (tiles == best_tiles && bits < best_bits))) ||
          (!dense && !best_dense && bits < best_bits)) begin
        best = shape;
        best_bits = bits;
        best_tiles = tiles;
        best_dense = dense;
      end
    end
    return best;
  endfunction

  if (Width % Lanes != 0) begin : gen_lane_check
    $error("bxw_ram_1r1w: Width must be a multiple of Lanes");
  end

`ifdef SYNTHESIS
  localparam bit MacroTarget = 1'b1;
`else
  localparam bit MacroTarget = 1'b0;
`endif
  localparam bit UseMacros = MacroTarget && (Depth * Width > FlopLimitBits);

  // a read of the address written on the same edge returns the old word, as
  // the register-file macro does, so callers that need the new word forward it
  if (!UseMacros) begin : gen_array
    logic [Width-1:0] memory  [Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        for (int unsigned lane = 0; lane < Lanes; lane++) begin
          if (lane_we_i[lane]) begin
            memory[waddr_i][lane*LaneWidth+:LaneWidth] <= wdata_i[lane*LaneWidth+:LaneWidth];
          end
        end
      end
      if (re_i) begin
        rdata_q <= memory[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : gen_macros
    localparam int unsigned Shape = pick_shape();
    localparam int unsigned MacroDepth = ShapeDepth[Shape];
    localparam int unsigned MacroWidth = ShapeWidth[Shape];
    localparam int unsigned MacroIndexWidth = $clog2(MacroDepth);
    localparam int unsigned DepthTiles = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned WidthTiles = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned TileIndexWidth = (DepthTiles > 1) ? $clog2(DepthTiles) : 1;
    localparam int unsigned PaddedWidth = WidthTiles * MacroWidth;
    // unused slots read as zero, so no select can pass the end of the array
    localparam int unsigned TileSlots = 2 ** TileIndexWidth;

    logic [TileIndexWidth-1:0] read_tile;
    logic [TileIndexWidth-1:0] write_tile;
    logic [MacroIndexWidth-1:0] macro_raddr;
    logic [MacroIndexWidth-1:0] macro_waddr;
    logic [PaddedWidth-1:0] padded_wdata;
    logic [PaddedWidth-1:0] padded_mask;
    logic [TileIndexWidth-1:0] read_tile_q;
    logic read_last_q;
    logic [Width-1:0] hold_q;
    // verilator lint_off UNUSEDSIGNAL
    // padding bits of the last macro column are never read
    logic [PaddedWidth-1:0] tile_rdata[TileSlots];
    // verilator lint_on UNUSEDSIGNAL

    if (DepthTiles > 1) begin : gen_tile_index
      assign read_tile  = TileIndexWidth'(raddr_i >> MacroIndexWidth);
      assign write_tile = TileIndexWidth'(waddr_i >> MacroIndexWidth);
    end else begin : gen_single_tile
      assign read_tile  = '0;
      assign write_tile = '0;
    end
    assign macro_raddr  = MacroIndexWidth'(raddr_i);
    assign macro_waddr  = MacroIndexWidth'(waddr_i);
    assign padded_wdata = PaddedWidth'(wdata_i);

    always_comb begin
      padded_mask = '0;
      for (int unsigned lane = 0; lane < Lanes; lane++) begin
        padded_mask[lane*LaneWidth+:LaneWidth] = {LaneWidth{lane_we_i[lane]}};
      end
    end

    // the macro output is undefined after an idle cycle, so the last read
    // word is kept here to match the flop array
    always_ff @(posedge clk_i) begin
      read_last_q <= re_i;
      if (re_i) begin
        read_tile_q <= read_tile;
      end
      hold_q <= rdata_o;
    end

    assign rdata_o = read_last_q ? tile_rdata[read_tile_q][Width-1:0] : hold_q;

    for (genvar row = DepthTiles; row < TileSlots; row++) begin : gen_spare_row
      assign tile_rdata[row] = '0;
    end

    for (genvar row = 0; row < DepthTiles; row++) begin : gen_row
      logic read_enable;
      logic write_enable;

      assign read_enable  = re_i && (read_tile == TileIndexWidth'(row));
      assign write_enable = we_i && (write_tile == TileIndexWidth'(row));

      for (genvar column = 0; column < WidthTiles; column++) begin : gen_column
        logic [MacroWidth-1:0] wd;
        logic [MacroWidth-1:0] mask;
        logic [MacroWidth-1:0] rd;

        assign wd = padded_wdata[column*MacroWidth+:MacroWidth];
        assign mask = padded_mask[column*MacroWidth+:MacroWidth];
        assign tile_rdata[row][column*MacroWidth+:MacroWidth] = rd;

        case (Shape)
          0: begin : gen_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(rd),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in (mask)
            );
          end
          default:
          begin : gen_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk_i),
                .ren_in   (read_enable),
                .raddr_in (macro_raddr),
                .rdata_out(rd),
                .wclk     (clk_i),
                .wen_in   (write_enable),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in (mask)
            );
          end
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  if (Depth != 2 ** IndexWidth) begin : gen_range_check
    read_addr_in_range :
    assert property (@(posedge clk_i) re_i |-> (32'(raddr_i) < Depth))
    else $error("bxw_ram_1r1w: read address %0d beyond depth %0d", $sampled(raddr_i), Depth);

    write_addr_in_range :
    assert property (@(posedge clk_i) we_i |-> (32'(waddr_i) < Depth))
    else $error("bxw_ram_1r1w: write address %0d beyond depth %0d", $sampled(waddr_i), Depth);
  end
`endif

endmodule
