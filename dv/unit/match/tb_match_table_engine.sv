// Test double of the compare engine for the table testbench: the same ports and matching
// rules, one table read at a time with no pipelining.
module bs_match_engine
  import bs_pkg::*;
  import bs_match_pkg::*;
#(
    parameter  int NUM_STREAMS = 4,
    parameter  int MAX_WIDTH   = 1280,
    parameter  int MAX_HEIGHT  = 800,
    parameter  int MATCH_PTS   = 2560,
    localparam int ER_ADDR_W   = $clog2(MATCH_REGIONS * MATCH_PTS),
    localparam int HR_ADDR_W   = MREGION_W + bucket_y_w(MAX_HEIGHT) + bucket_x_w(MAX_WIDTH)
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  bs_cfg_t         [NUM_STREAMS-1:0][1:0] cfg,
    input  logic                                   q_valid,
    output logic                                   q_ready,
    input  query_t                                 q,
    output logic                                   er_en,
    output logic            [   STREAM_W-1:0]      er_stream,
    output logic            [  ER_ADDR_W-1:0]      er_addr,
    input  entry_row_t                             er_data,
    output logic                                   hr_en,
    output logic            [   STREAM_W-1:0]      hr_stream,
    output logic            [  HR_ADDR_W-1:0]      hr_addr,
    input  head_row_t                              hr_data,
           bs_mentry_if.src                        entry,
    output logic                                   walking,
    output logic                                   idle
);

  localparam int BX_W = bucket_x_w(MAX_WIDTH);
  localparam int BY_W = bucket_y_w(MAX_HEIGHT);

  typedef enum logic [2:0] {
    S_IDLE,
    S_OWN,
    S_BUCKET,
    S_HEAD,
    S_VISIT,
    S_EMIT
  } state_e;

  state_e                         state;
  query_t                         cur;
  entry_row_t                     own;
  int                             wait_count;
  int                             bucket;
  int                             head_count;
  int                             visit_in_bucket;
  int                             visits;
  logic            [ MSLOT_W-1:0] chain_a;
  logic            [ MSLOT_W-1:0] chain_b;
  logic                           reading;
  bs_match_entry_t                result;
  logic                           has_best;
  logic                           has_second;
  logic                           out_valid;
  bs_match_entry_t                out_entry;
  logic            [STREAM_W-1:0] out_stream;

  function automatic int sq_dist(input entry_row_t a, input entry_row_t b);
    int sum;
    sum = 0;
    for (int i = 0; i < DESC_DIM; i++) begin
      int d;
      d = int'($signed(a.desc[8*i+:8])) - int'($signed(b.desc[8*i+:8]));
      sum += d * d;
    end
    return sum;
  endfunction

  function automatic bs_cfg_t qcfg(input query_t qq);
    return cfg[qq.stream][qq.epoch[0]];
  endfunction

  function automatic int radius(input query_t qq);
    int k;
    k = int'(qcfg(qq).match_shift);
    return (int'(qcfg(qq).match_radius) > (1 << k)) ? (1 << k) : int'(qcfg(qq).match_radius);
  endfunction

  // Bucket b of the 3x3 walk is walked
  function automatic bit walked(input query_t qq, input entry_row_t me, input int b, output int bx,
                                output int by);
    int k;
    int bb;
    int r16;
    k   = int'(qcfg(qq).match_shift);
    bb  = 16 << k;
    r16 = 16 * radius(qq);
    by  = (int'(me.y) >> (4 + k)) + b / 3 - 1;
    bx  = (int'(me.x) >> (4 + k)) + b % 3 - 1;
    if (bx < 0 || by < 0) return 0;
    if (!(bb * bx <= int'(me.x) + r16 && bb * (bx + 1) > int'(me.x) - r16)) return 0;
    if (!(bb * by <= int'(me.y) + r16 && bb * (by + 1) > int'(me.y) - r16)) return 0;
    return 1;
  endfunction

  assign q_ready = (state == S_IDLE) && !out_valid && rst_n;
  assign idle = (state == S_IDLE) && !out_valid;
  assign walking = (state != S_IDLE) && (state != S_EMIT);
  assign entry.valid = out_valid;
  assign entry.stream = out_stream;
  assign entry.entry = out_entry;

  always_ff @(posedge clk) begin
    er_en <= 1'b0;
    hr_en <= 1'b0;
    if (!rst_n) begin
      state <= S_IDLE;
      out_valid <= 1'b0;
      reading <= 1'b0;
    end else begin
      if (out_valid && entry.ready) begin
        out_valid <= 1'b0;
      end
      case (state)
        S_IDLE: begin
          if (q_valid && q_ready) begin
            cur <= q;
            er_en <= 1'b1;
            er_stream <= q.stream;
            er_addr <= ER_ADDR_W'(32'(q.q_region) * MATCH_PTS + 32'(q.q_slot));
            wait_count <= 2;
            state <= S_OWN;
          end
        end
        S_OWN: begin
          if (wait_count > 0) begin
            wait_count <= wait_count - 1;
          end else begin
            own <= er_data;
            result <= '0;
            result.ring_idx <= er_data.ring_idx;
            result.frame_num <= cur.frame_num;
            result.best_dist <= '1;
            result.second_dist <= '1;
            has_best <= 1'b0;
            has_second <= 1'b0;
            visits <= 0;
            bucket <= 0;
            if (!cur.prev_valid) begin
              result.flags[MFLAG_NO_PREV] <= 1'b1;
              state <= S_EMIT;
            end else begin
              result.flags[MFLAG_PREV_CUT] <= cur.prev_cut;
              state <= S_BUCKET;
            end
          end
        end
        S_BUCKET: begin
          int bx;
          int by;
          if (bucket == 9) begin
            state <= S_EMIT;
          end else if (walked(cur, own, bucket, bx, by)) begin
            hr_en <= 1'b1;
            hr_stream <= cur.stream;
            hr_addr <= {cur.p_region, BY_W'(by), BX_W'(bx)};
            wait_count <= 2;
            state <= S_HEAD;
          end else begin
            bucket <= bucket + 1;
          end
        end
        S_HEAD: begin
          if (wait_count > 0) begin
            wait_count <= wait_count - 1;
          end else begin
            head_count <= int'(hr_data.count);
            chain_a <= hr_data.h0;
            chain_b <= hr_data.h1;
            visit_in_bucket <= 0;
            reading <= 1'b0;
            state <= S_VISIT;
          end
        end
        S_VISIT: begin
          if (!reading) begin
            if (visit_in_bucket == head_count) begin
              bucket <= bucket + 1;
              state  <= S_BUCKET;
            end else if (visits == int'(qcfg(cur).match_visit_max)) begin
              result.flags[MFLAG_CAPPED] <= 1'b1;
              state <= S_EMIT;
            end else begin
              er_en <= 1'b1;
              er_stream <= cur.stream;
              er_addr <= ER_ADDR_W'(32'(cur.p_region) * MATCH_PTS
                  + 32'((visit_in_bucket % 2 == 0) ? chain_a : chain_b));
              wait_count <= 2;
              reading <= 1'b1;
            end
          end else if (wait_count > 0) begin
            wait_count <= wait_count - 1;
          end else begin
            int dx;
            int dy;
            int r16;
            int d;
            reading <= 1'b0;
            if (visit_in_bucket % 2 == 0) chain_a <= er_data.link;
            else chain_b <= er_data.link;
            visit_in_bucket <= visit_in_bucket + 1;
            visits <= visits + 1;
            dx  = int'(er_data.x) - int'(own.x);
            dy  = int'(er_data.y) - int'(own.y);
            r16 = 16 * radius(cur);
            if (dx * dx + dy * dy <= r16 * r16 && (!qcfg(
                    cur
                ).match_sign || er_data.sign == own.sign)) begin
              d = sq_dist(er_data, own);
              if (result.candidates != 8'hFF) result.candidates <= result.candidates + 1'b1;
              if (!has_best || d < int'(result.best_dist)) begin
                result.second_dist <= result.best_dist;
                has_second <= has_best;
                result.best_dist <= 32'(d);
                result.best_idx <= er_data.ring_idx;
                has_best <= 1'b1;
              end else if (!has_second || d < int'(result.second_dist)) begin
                result.second_dist <= 32'(d);
                has_second <= 1'b1;
              end
            end
          end
        end
        S_EMIT: begin
          if (!out_valid) begin
            out_entry <= result;
            out_entry.flags[MFLAG_FOUND] <= has_best;
            out_entry.flags[MFLAG_RATIO] <= has_best && (!has_second
                || 40'(result.best_dist) * 256 < 40'(result.second_dist) * 40'(qcfg(
                cur
            ).match_ratio));
            out_stream <= cur.stream;
            out_valid <= 1'b1;
            state <= S_IDLE;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

endmodule
