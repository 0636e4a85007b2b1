// Behavioural store of one (stream, scale): both read ports answer STORE_RD_LAT cycles
// after the request from the frame's integral image.
module tb_ori_store
  import bs_pkg::*;
  import tb_ori_pkg::*;
#(
    parameter int STREAM = 0,
    parameter int SCALE  = 0
) (
    input logic           clk,
          bs_srd_if.store sii,
          bs_srd_if.store haar
);

  typedef struct packed {
    logic                       valid;
    logic [1:0]                 row_ok;
    logic [1:0][1:0][SII_W-1:0] data;
  } sii_rsp_t;

  typedef struct packed {
    logic                          valid;
    logic [1:0]                    row_ok;
    logic [1:0][1:0][2*HAAR_W-1:0] data;
  } haar_rsp_t;

  sii_rsp_t  sii_pipe [STORE_RD_LAT];
  haar_rsp_t haar_pipe[STORE_RD_LAT];
  int        requests;

  initial begin
    requests = 0;
    for (int i = 0; i < STORE_RD_LAT; i++) begin
      sii_pipe[i]  = '0;
      haar_pipe[i] = '0;
    end
  end

  always @(posedge clk) begin
    sii_rsp_t  sii_next;
    haar_rsp_t haar_next;
    int        row;
    int        col;

    sii_next = '0;
    if (sii.req_valid) begin
      row = int'(sii.req_row);
      col = int'(sii.req_col);
      requests++;
      sii_next.valid = 1'b1;
      for (int r = 0; r < 2; r++) begin
        sii_next.row_ok[r] = (row + r != lost_row[STREAM][SCALE]);
        for (int c = 0; c < 2; c++) begin
          sii_next.data[r][c] = SII_W'(tb_ori_pkg::sii(STREAM, SCALE, col + c, row + r));
        end
      end
    end

    haar_next = '0;
    if (haar.req_valid) begin
      row = int'(haar.req_row);
      col = int'(haar.req_col);
      requests++;
      haar_next.valid  = 1'b1;
      haar_next.row_ok = 2'b11;
      for (int r = 0; r < 2; r++) begin
        for (int c = 0; c < 2; c++) begin
          haar_next.data[r][c] = haar_word(STREAM, SCALE, col + c, row + r);
        end
      end
    end

    sii_pipe[0]  <= sii_next;
    haar_pipe[0] <= haar_next;
    for (int i = 1; i < STORE_RD_LAT; i++) begin
      sii_pipe[i]  <= sii_pipe[i-1];
      haar_pipe[i] <= haar_pipe[i-1];
    end
  end

  assign sii.rsp_valid = sii_pipe[STORE_RD_LAT-1].valid;
  assign sii.rsp_row_ok = sii_pipe[STORE_RD_LAT-1].row_ok;
  assign sii.rsp_data = sii_pipe[STORE_RD_LAT-1].data;
  assign haar.rsp_valid = haar_pipe[STORE_RD_LAT-1].valid;
  assign haar.rsp_row_ok = haar_pipe[STORE_RD_LAT-1].row_ok;
  assign haar.rsp_data = haar_pipe[STORE_RD_LAT-1].data;

endmodule
