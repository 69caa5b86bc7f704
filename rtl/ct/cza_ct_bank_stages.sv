module cza_ct_bank_stages (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  input  logic                                  issue_i,
  input  cza_ct_bank_pkg::cza_ct_op_t           issue_op_i,
  input  logic                                  issue_replay_i,
  input  logic                                  relocate_start_i,

  // update stage outcome
  input  logic                                  update_retire_i,
  input  logic [cza_ct_pkg::WAYS-1:0]           update_write_i,
  input  logic                                  update_result_valid_i,
  input  cza_ct_pkg::cza_ct_bank_result_t       update_result_i,
  input  logic                                  update_response_valid_i,
  input  cza_ct_pkg::cza_ct_maint_rsp_t         update_response_i,
  input  logic                                  update_create_event_i,
  input  cza_ct_pkg::cza_ct_event_t             update_event_i,
  input  logic                                  update_created_i,
  input  logic [cza_ct_bank_pkg::RESIDENTS-1:0] update_removed_i,
  input  cza_ct_bank_pkg::cza_ct_location_t     update_location_i,

  // key location found by the compare
  input  cza_ct_bank_pkg::cza_ct_location_t     u_location_i,

  input  logic                                  relocate_event_valid_i,
  input  cza_ct_pkg::cza_ct_event_t             relocate_event_i,

  output logic                                  c_valid_o,
  output cza_ct_bank_pkg::cza_ct_op_t           c_op_o,
  output logic                                  replay_o,
  output logic                                  u_valid_o,
  output cza_ct_bank_pkg::cza_ct_op_t           u_op_o,
  output logic                                  w_valid_o,
  output cza_ct_bank_pkg::cza_ct_op_t           w_op_o,
  output logic [cza_ct_pkg::WAYS-1:0]           w_write_o,
  output logic                                  w_result_valid_o,
  output cza_ct_pkg::cza_ct_bank_result_t       w_result_o,
  output logic                                  w_response_valid_o,
  output cza_ct_pkg::cza_ct_maint_rsp_t         w_response_o,
  output logic                                  w_created_o,
  output logic [cza_ct_bank_pkg::RESIDENTS-1:0] w_removed_o,
  output cza_ct_bank_pkg::cza_ct_location_t     w_location_o,
  output cza_ct_bank_pkg::cza_ct_location_t     source_location_o,

  // operation that started a relocation
  output cza_ct_bank_pkg::cza_ct_kind_e         relocate_kind_o,
  output logic [cza_ct_pkg::SEQ_W-1:0]          relocate_seq_o,

  output logic                                  event_push_o,
  output cza_ct_pkg::cza_ct_event_t             event_push_data_o
);

  import cza_ct_pkg::*;
  import cza_ct_bank_pkg::*;

  logic c_valid;
  cza_ct_op_t c_op;
  logic replay;
  logic u_valid;
  cza_ct_op_t u_op;
  logic w_valid;
  cza_ct_op_t w_op;
  logic w_create_event;
  cza_ct_event_t w_event;
  cza_ct_location_t w_location;
  cza_ct_location_t last_location;
  cza_ct_location_t source_location;

  // valid bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid <= 1'b0;
      replay <= 1'b0;
      u_valid <= 1'b0;
      w_valid <= 1'b0;
    end else begin
      if (relocate_start_i) begin
        replay <= c_valid;
        u_valid <= 1'b0;
        w_valid <= 1'b0;
      end else begin
        c_valid <= issue_i || (replay && !issue_replay_i);
        if (issue_replay_i) begin
          replay <= 1'b0;
        end
        u_valid <= c_valid && !replay;
        w_valid <= u_valid && update_retire_i;
      end
    end
  end

  // operations and write-back outcome
  always_ff @(posedge clk_i) begin
    if (issue_i && !relocate_start_i) begin
      c_op <= issue_op_i;
    end
    if (c_valid && !replay && !relocate_start_i) begin
      u_op <= c_op;
    end

    if (u_valid) begin
      w_op <= u_op;
      w_write_o <= update_write_i;
      w_result_valid_o <= update_result_valid_i;
      w_result_o <= update_result_i;
      w_response_valid_o <= update_response_valid_i;
      w_response_o <= update_response_i;
      w_create_event <= update_create_event_i;
      w_event <= update_event_i;
      w_created_o <= update_created_i;
      w_removed_o <= update_removed_i;
      w_location <= update_location_i;
    end
    if (w_valid) begin
      last_location <= w_location;
    end
    if (relocate_start_i) begin
      relocate_kind_o <= u_op.kind;
      relocate_seq_o <= u_op.seq;
    end
  end

  // location from the compare, or from the operation one or two ahead
  always_comb begin
    unique case (u_op.source)
      SOURCE_WRITE: source_location = w_location;
      SOURCE_LAST: source_location = last_location;
      default: source_location = u_location_i;
    endcase
  end

  assign c_valid_o = c_valid;
  assign c_op_o = c_op;
  assign replay_o = replay;
  assign u_valid_o = u_valid;
  assign u_op_o = u_op;
  assign w_valid_o = w_valid;
  assign w_op_o = w_op;
  assign w_location_o = w_location;
  assign source_location_o = source_location;

  // single events for the queue
  assign event_push_o = (w_valid && w_create_event) || relocate_event_valid_i;
  assign event_push_data_o = relocate_event_valid_i ? relocate_event_i : w_event;

endmodule
