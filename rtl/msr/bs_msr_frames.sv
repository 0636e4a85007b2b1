// Frame table of one scale: base row, closure and last rows of every frame tag, and the
// column count of each frame. A frame's entry is set at its start of frame and completed
// at its closure, or at once when its end is displaced. A closure that comes after a later
// frame has taken the tag leaves the entry alone, which we see from the closing frame's
// lower margin row lying before the fbase that the tag holds.
module bs_msr_frames
  import bs_pkg::*;
  import bs_msr_pkg::*;
#(
    parameter int S0 = 2,
    parameter int MAX_WIDTH = 1280,
    localparam int NUM_FRAMES = 1 << FTAG_W,
    localparam int COL_W = $clog2(msr_cols(MAX_WIDTH, S0) + 2)
) (
    input logic clk,
    input logic rst_n,

    // Start of frame, and its column count two cycles later
    input  logic                sof,
    input  logic [  FTAG_W-1:0] sof_frame,
    input  logic [ROWSEQ_W-1:0] sof_fbase,
    input  logic [   POS_W-1:0] width,
    input  logic                cols_valid,
    input  logic [  FTAG_W-1:0] cols_frame,
    output logic [   COL_W-1:0] open_cols,

    // Closure at the Haar side
    input logic                 close,
    input logic [   FTAG_W-1:0] close_frame,
    input logic [ ROWSEQ_W-1:0] close_end_seq,
    input logic [MSR_IDX_W-1:0] close_rows,
    input logic                 close_whole,

    // Closure of a displaced end
    input logic                 displaced,
    input logic [   FTAG_W-1:0] displaced_frame,
    input logic [ ROWSEQ_W-1:0] displaced_end_seq,
    input logic [MSR_IDX_W-1:0] displaced_rows,
    input logic                 displaced_whole,

    // Table
    output logic [NUM_FRAMES-1:0]                fbase_valid,
    output logic [NUM_FRAMES-1:0][ ROWSEQ_W-1:0] fbase,
    output logic [NUM_FRAMES-1:0]                closed,
    output logic [NUM_FRAMES-1:0][ ROWSEQ_W-1:0] last_seq,
    output logic [NUM_FRAMES-1:0][MSR_IDX_W-1:0] frame_cols,
    output logic [NUM_FRAMES-1:0][MSR_IDX_W-1:0] sii_last,
    output logic [NUM_FRAMES-1:0][MSR_IDX_W-1:0] haar_last,
    output logic [NUM_FRAMES-1:0]                frame_whole
);

  localparam int RECIP = msr_recip(S0);
  localparam int PROD_W = POS_W + 1 + MSR_RECIP_SHIFT;

  // Column count of the new frame
  logic [   POS_W:0] cols_sum;
  logic [PROD_W-1:0] cols_prod;

  always_ff @(posedge clk) begin
    cols_sum  <= (POS_W + 1)'(width) + (POS_W + 1)'(S0 - 1);
    cols_prod <= PROD_W'(cols_sum) * PROD_W'(RECIP);
  end

  always_ff @(posedge clk) begin
    if (cols_valid) begin
      open_cols <= COL_W'(cols_prod >> MSR_RECIP_SHIFT);
    end
  end

  // Closures
  logic [ROWSEQ_W-1:0] close_span;
  logic                close_write;

  assign close_span  = close_end_seq - fbase[close_frame];
  assign close_write = close && !close_span[ROWSEQ_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fbase_valid <= '0;
      fbase <= '0;
      closed <= '0;
      last_seq <= '0;
    end else begin
      if (close_write) begin
        closed[close_frame]   <= 1'b1;
        last_seq[close_frame] <= close_end_seq - 1'b1;
      end
      if (displaced) begin
        closed[displaced_frame]   <= 1'b1;
        last_seq[displaced_frame] <= displaced_end_seq - 1'b1;
      end
      if (sof) begin
        fbase_valid[sof_frame] <= 1'b1;
        fbase[sof_frame] <= sof_fbase;
        closed[sof_frame] <= 1'b0;
      end
    end
  end

  // A new tag's fbase_valid reaches the read ports three cycles before its column count
  // does. The table is reset so that a read in those cycles after reset sees zero.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_cols <= '0;
      sii_last <= '0;
      haar_last <= '0;
      frame_whole <= '0;
    end else begin
      if (close_write) begin
        sii_last[close_frame] <= close_rows - 1'b1;
        haar_last[close_frame] <= close_rows - 1'b1;
        frame_whole[close_frame] <= close_whole;
      end
      if (displaced) begin
        sii_last[displaced_frame] <= displaced_rows - 1'b1;
        haar_last[displaced_frame] <= displaced_rows - 1'b1;
        frame_whole[displaced_frame] <= displaced_whole;
      end
      if (cols_valid) begin
        frame_cols[cols_frame] <= MSR_IDX_W'(cols_prod >> MSR_RECIP_SHIFT);
      end
    end
  end

endmodule
