// Completion of released writes in the commit buffer: bus B responses and window writes.
module flm_cb_done
  import flm_pkg::*;
#(
  parameter  flm_cfg_t    Cfg    = FLM_CFG_DEFAULT,
  localparam int unsigned Writes = Cfg.cb_writes,
  localparam int unsigned EntryW = $clog2(Writes)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic   [  EntryW-1:0] head_idx_i,
  input  logic                  clear_i,        // an AW is accepted into the entry
  input  logic   [  EntryW-1:0] clear_idx_i,
  input  logic                  sent_i,         // the AW of the entry leaves
  input  logic   [  EntryW-1:0] sent_idx_i,
  input  logic   [AXI_ID_W-1:0] sent_id_i,
  input  logic                  sent_local_i,   // a held window write, answered by the bridge
  input  logic                  local_done_i,   // last access of a held window write made
  input  logic                  mst_b_valid_i,
  input  axi_b_t                mst_b_i,
  output logic                  mst_b_ready_o,
  output logic                  b_valid_o,      // a bus or split window B is registered
  output axi_b_t                b_o,
  output logic                  b_hit_o,
  output logic   [  EntryW-1:0] b_hit_idx_o,
  input  logic                  b_pop_i,
  output logic   [  Writes-1:0] done_o,
  output logic   [  Writes-1:0] done_n_o,       // complement copy of done_o
  output logic   [  Writes-1:0] waiting_o       // a released write waits for its completion
);

  typedef logic [EntryW-1:0] entry_idx_t;

  // BUS B STAGE
  // Bus responses are registered before the ID lookup. The two places keep one response
  // per cycle, and b_ready is a register that promises a free place.
  localparam int unsigned BStage = 2;

  axi_b_t [BStage-1:0] bq_q;
  logic [1:0] bq_count_q;
  logic [1:0] bq_count_d;
  logic bq_push;
  logic b_room_q;

  // The synchronized reset gates the register, so no response is taken during reset.
  assign mst_b_ready_o = rst_ni && b_room_q;
  assign bq_push = mst_b_valid_i && mst_b_ready_o;
  assign bq_count_d = bq_count_q + 2'(bq_push) - 2'(b_pop_i);
  assign b_valid_o = bq_count_q != '0;
  assign b_o = bq_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bq_count_q <= '0;
      b_room_q   <= 1'b1;
    end else begin
      bq_count_q <= bq_count_d;
      b_room_q   <= 32'(bq_count_d) < BStage;
    end
  end

  always_ff @(posedge clk_i) begin
    if (bq_push && (bq_count_q == 2'd0 || (bq_count_q == 2'd1 && b_pop_i))) begin
      bq_q[0] <= mst_b_i;
    end else if (b_pop_i) begin
      bq_q[0] <= bq_q[1];
    end
    if (bq_push && bq_count_q == 2'd1 && !b_pop_i) begin
      bq_q[1] <= mst_b_i;
    end
  end

  // ENTRY STATE
  // The finished flag is kept twice, the copy as its complement, so the page check can
  // compare them and synthesis cannot merge the two registers.
  logic [Writes-1:0] done_q;
  logic [Writes-1:0] done_n_q;
  logic [Writes-1:0] done_d;
  logic [Writes-1:0] done_n_d;
  logic [Writes-1:0] b_wait_q;  // AW left, B not yet back
  logic [Writes-1:0] b_wait_d;
  logic [Writes-1:0] local_wait_q;  // window write released, last access not yet made
  logic [Writes-1:0] local_wait_d;
  logic [AXI_ID_W-1:0] b_id_q[Writes];
  logic local_done_q;

  always_ff @(posedge clk_i) begin
    if (sent_i) begin
      b_id_q[sent_idx_i] <= sent_id_i;
    end
  end

  // The window completion takes the same register stage as a bus B, so a window write
  // frees its page in the same cycle after its last access as a bus write after its B.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      local_done_q <= 1'b0;
    end else begin
      local_done_q <= local_done_i;
    end
  end

  // LOOKUP
  // A bus response belongs to the oldest entry of its ID whose AW has left and whose
  // response has not come back. Window writes finish in release order among themselves.
  logic [Writes-1:0] b_cand;
  logic local_hit;
  entry_idx_t local_idx;

  always_comb begin
    for (int unsigned i = 0; i < Writes; i++) begin
      b_cand[i] = b_wait_q[i] && b_id_q[i] == bq_q[0].id;
    end
  end

  always_comb begin
    entry_idx_t idx;
    b_hit_o = 1'b0;
    b_hit_idx_o = '0;
    local_hit = 1'b0;
    local_idx = '0;
    for (int k = Writes - 1; k >= 0; k--) begin
      idx = head_idx_i + entry_idx_t'(k);
      if (b_cand[idx]) begin
        b_hit_o = 1'b1;
        b_hit_idx_o = idx;
      end
      if (local_wait_q[idx]) begin
        local_hit = 1'b1;
        local_idx = idx;
      end
    end
  end

  // UPDATE
  always_comb begin
    done_d = done_q;
    done_n_d = done_n_q;
    b_wait_d = b_wait_q;
    local_wait_d = local_wait_q;
    if (b_pop_i && b_hit_o) begin
      done_d[b_hit_idx_o]   = 1'b1;
      done_n_d[b_hit_idx_o] = 1'b0;
      b_wait_d[b_hit_idx_o] = 1'b0;
    end
    if (local_done_q && local_hit) begin
      done_d[local_idx] = 1'b1;
      done_n_d[local_idx] = 1'b0;
      local_wait_d[local_idx] = 1'b0;
    end
    if (sent_i) begin
      b_wait_d[sent_idx_i] = !sent_local_i;
      local_wait_d[sent_idx_i] = sent_local_i;
    end
    if (clear_i) begin
      done_d[clear_idx_i] = 1'b0;
      done_n_d[clear_idx_i] = 1'b1;
      b_wait_d[clear_idx_i] = 1'b0;
      local_wait_d[clear_idx_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
      done_n_q <= '1;
      b_wait_q <= '0;
      local_wait_q <= '0;
    end else begin
      done_q <= done_d;
      done_n_q <= done_n_d;
      b_wait_q <= b_wait_d;
      local_wait_q <= local_wait_d;
    end
  end

  assign done_o = done_q;
  assign done_n_o = done_n_q;
  assign waiting_o = b_wait_q | local_wait_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  default clocking cb_clk @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_bus_b_known :
  assert property (b_valid_o |-> b_hit_o);
  a_local_known :
  assert property (local_done_q |-> local_hit);
  a_b_stage_bound :
  assert property (32'(bq_count_q) <= BStage);
  a_b_stage_room :
  assert property (bq_push |-> 32'(bq_count_q) < BStage || b_pop_i);
  a_pop_valid :
  assert property (b_pop_i |-> b_valid_o);
  a_wait_apart :
  assert property (!(|(b_wait_q & local_wait_q)));
`endif

endmodule
