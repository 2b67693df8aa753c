// K-best preparation checker

module aly_kb_prep_checker
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    // a proof of this stage alone takes its input rule as given
    parameter bit ASSUME_INPUTS = 1'b0,
    localparam int unsigned STAGES = 10,
    localparam int unsigned CARRY_W = $bits(
        ctx_t
    ) + $bits(
        layer_count_t
    ) + 1 + $bits(
        sym_t
    ) + LAYERS_MAX * $bits(
        row_t
    )
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     run,
    input logic                     in_valid,
    input slot_t                    in_slot,
    input vector_id_t               in_id,
    input kb_vector_t               in_vector,
    input logic                     head_write,
    input vector_id_t               head_write_id,
    input kb_head_t                 head_write_data,
    input logic                     forward_valid,
    input slot_t                    forward_slot,
    input vector_id_t               forward_id,
    input logic       [ STAGES-1:0] valid_q,
    input logic       [ STAGES-1:0] seed_q,
    input vector_id_t               id_q           [STAGES],
    input slot_t                    slot_q         [STAGES],
    input kb_vector_t               vector_q,
    input logic       [CARRY_W-1:0] stage_carry    [STAGES]
);

  // same layout as the stage's own carry record
  typedef struct packed {
    ctx_t ctx;
    layer_count_t layers;
    logic seed_valid;
    sym_t seed;
    row_t [LAYERS_MAX-1:0] rs_diag;
  } carry_t;

  // what the list head of a vector must carry
  typedef struct packed {
    slot_t slot;
    vector_id_t id;
    ctx_t ctx;
    layer_count_t layers;
    logic seed_valid;
    sym_t seed;
  } record_t;

  logic [STAGES-1:0] shadow_valid_q;
  record_t shadow_q[STAGES];
  record_t offered;
  record_t last;
  logic head_ok;
  logic [STAGES-1:0] stage_ok;

  assign offered = '{
          slot: in_slot,
          id: in_id,
          ctx: in_vector.ctx,
          layers: in_vector.layers,
          seed_valid: in_vector.seed_valid,
          seed: in_vector.seed
      };

  // shadow every accepted vector through the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_valid_q <= '0;
    end else if (run) begin
      shadow_valid_q <= {shadow_valid_q[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (run && in_valid) begin
      shadow_q[0] <= offered;
    end
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      if (run && shadow_valid_q[stage-1]) begin
        shadow_q[stage] <= shadow_q[stage-1];
      end
    end
  end

  // compare the head write with the vector in the last stage
  assign last = shadow_q[STAGES-1];
  assign head_ok = head_write_id == last.id && forward_id == last.id && forward_slot == last.slot
      && head_write_data.ctx == last.ctx && head_write_data.layers == last.layers
      && head_write_data.seed_valid == last.seed_valid && head_write_data.seed == last.seed;

  // match every stage register with the shadow
  always_comb begin
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      carry_t carry;
      carry = carry_t'(stage_carry[stage]);
      stage_ok[stage] = id_q[stage] == shadow_q[stage].id && slot_q[stage] == shadow_q[stage].slot
          && seed_q[stage] == shadow_q[stage].seed_valid;
      if (stage == 0) begin
        stage_ok[stage] = stage_ok[stage] && vector_q.ctx == shadow_q[stage].ctx
            && vector_q.layers == shadow_q[stage].layers
            && vector_q.seed_valid == shadow_q[stage].seed_valid
            && vector_q.seed == shadow_q[stage].seed;
      end else begin
        stage_ok[stage] = stage_ok[stage] && carry.ctx == shadow_q[stage].ctx
            && carry.layers == shadow_q[stage].layers
            && carry.seed_valid == shadow_q[stage].seed_valid && carry.seed == shadow_q[stage].seed;
      end
    end
  end

  // input rule
  if (ASSUME_INPUTS) begin : g_assume
    m_in_run :
    assume property (@(posedge clk) !rst_n || !in_valid || run);
  end else begin : g_assert
    a_prep_in_run :
    assert property (@(posedge clk) !rst_n || !in_valid || run)
    else $error("aly_kb_prep: vector taken while frozen");
  end

  // each vector leaves exactly once, ten running edges after it was taken
  a_prep_head_write :
  assert property (@(posedge clk) !rst_n || head_write == (run && shadow_valid_q[STAGES-1]))
  else $error("aly_kb_prep: list head written without a vector in the last stage");

  a_prep_forward :
  assert property (@(posedge clk) !rst_n || forward_valid == shadow_valid_q[STAGES-1])
  else $error("aly_kb_prep: forward without a vector in the last stage");

  a_prep_head_data :
  assert property (@(posedge clk) !rst_n || !forward_valid || head_ok)
  else $error("aly_kb_prep: list head or forward differs from its vector");

  // Strengthen the induction. These hold by construction of the stages.
  a_prep_valid :
  assert property (@(posedge clk) !rst_n || valid_q == shadow_valid_q)
  else $error("aly_kb_prep: stage valids differ from the vectors taken");

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    a_prep_stage :
    assert property (@(posedge clk) !rst_n || !shadow_valid_q[stage] || stage_ok[stage])
    else $error("aly_kb_prep: stage %0d holds the wrong id, slot or seed", stage);
  end

endmodule
