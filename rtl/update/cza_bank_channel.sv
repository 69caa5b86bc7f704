module cza_bank_channel
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type bank_req_t = cza_bank_req_t,
  parameter type bank_rsp_t = cza_bank_rsp_t,
  localparam int unsigned BANKS = CFG.banks,
  localparam int unsigned BANK_INDEX_W = cza_clog2(BANKS)
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  issue_valid_i,
  output logic                  issue_ready_o,
  input  logic [BANK_W-1:0]     issue_bank_i,
  input  bank_req_t             issue_req_i,
  output logic                  rsp_valid_o,
  output bank_rsp_t             rsp_o,
  output logic                  busy_o,
  output logic [BANK_W-1:0]     bank_o,
  output logic [BANKS-1:0]      bank_req_valid_o,
  output bank_req_t             bank_req_o,
  input  logic [BANKS-1:0]      bank_req_ready_i,
  input  logic [BANKS-1:0]      bank_rsp_valid_i,
  input  bank_rsp_t [BANKS-1:0] bank_rsp_i
);

  typedef enum logic [1:0] {
    CHANNEL_IDLE,
    CHANNEL_REQUEST,
    CHANNEL_WAIT
  } channel_state_e;

  channel_state_e state;
  logic [BANK_W-1:0] bank;
  bank_req_t request;
  logic granted;
  logic answered;
  logic [BANK_INDEX_W-1:0] bank_index;

  assign bank_index = BANK_INDEX_W'(bank);

  assign granted = (state == CHANNEL_REQUEST) && bank_req_ready_i[bank_index];
  assign answered = (state == CHANNEL_WAIT) && bank_rsp_valid_i[bank_index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= CHANNEL_IDLE;
      bank <= '0;
      rsp_valid_o <= 1'b0;
    end else begin
      rsp_valid_o <= answered;
      unique case (state)
        CHANNEL_IDLE: begin
          if (issue_valid_i) begin
            state <= CHANNEL_REQUEST;
            bank <= issue_bank_i;
          end
        end
        CHANNEL_REQUEST: begin
          if (granted) begin
            state <= CHANNEL_WAIT;
          end
        end
        CHANNEL_WAIT: begin
          if (answered) begin
            state <= CHANNEL_IDLE;
          end
        end
        default: state <= CHANNEL_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_valid_i && issue_ready_o) begin
      request <= issue_req_i;
    end
    if (answered) begin
      rsp_o <= bank_rsp_i[bank_index];
    end
  end

  assign issue_ready_o = (state == CHANNEL_IDLE);
  assign busy_o = (state != CHANNEL_IDLE);
  assign bank_o = bank;
  assign bank_req_o = request;

  always_comb begin
    bank_req_valid_o = '0;
    bank_req_valid_o[bank_index] = (state == CHANNEL_REQUEST);
  end

`ifndef SYNTHESIS
  bank_in_range_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue_valid_i |-> (32'(issue_bank_i) < BANKS));
  request_held_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state == CHANNEL_REQUEST) && !granted |=> (state == CHANNEL_REQUEST) && $stable(bank)
      && $stable(bank_req_o));
  no_stray_response_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (state == CHANNEL_REQUEST) |-> !bank_rsp_valid_i[bank_index]);
`endif

endmodule
