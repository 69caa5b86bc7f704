module cza_bank_port
  import cza_pkg::*;
#(
  parameter cza_pkg::cza_cfg_t CFG = cza_pkg::CZA_CFG_SHIPPED,
  parameter type bank_req_t = cza_bank_req_t,
  parameter type bank_rsp_t = cza_bank_rsp_t,
  localparam int unsigned BANKS = CFG.banks
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        relocation_select_i,
  input  logic [1:0]                  command_valid_i,
  input  logic [1:0][BANK_W-1:0]      command_bank_i,
  input  bank_req_t [1:0]             command_req_i,
  input  logic                        relocation_valid_i,
  input  logic [BANK_W-1:0]           relocation_bank_i,
  input  bank_req_t                   relocation_req_i,
  input  logic [BANKS-1:0]            cleanup_valid_i,
  input  bank_req_t [BANKS-1:0]       cleanup_req_i,
  output logic [1:0]                  ready_o,
  output logic [1:0]                  rsp_valid_o,
  output bank_rsp_t [1:0]             rsp_o,
  output logic [1:0]                  busy_o,
  output logic [BANKS-1:0]            bank_req_valid_o,
  output bank_req_t [BANKS-1:0]       bank_req_o,
  input  logic [BANKS-1:0]            bank_req_ready_i,
  input  logic [BANKS-1:0]            bank_rsp_valid_i,
  input  bank_rsp_t [BANKS-1:0]       bank_rsp_i
);

  logic [1:0] issue_valid;
  logic [1:0][BANK_W-1:0] issue_bank;
  bank_req_t [1:0] issue_req;
  logic [1:0][BANK_W-1:0] channel_bank;
  logic [1:0][BANKS-1:0] channel_req_valid;
  bank_req_t [1:0] channel_req;

  // channel 0 also serves relocation, which never overlaps a command access
  always_comb begin
    issue_valid = command_valid_i;
    issue_bank = command_bank_i;
    issue_req = command_req_i;
    if (relocation_select_i) begin
      issue_valid[0] = relocation_valid_i;
      issue_bank[0] = relocation_bank_i;
      issue_req[0] = relocation_req_i;
    end
  end

  for (genvar c = 0; c < 2; c++) begin : g_channel
    cza_bank_channel #(
      .CFG(CFG),
      .bank_req_t(bank_req_t),
      .bank_rsp_t(bank_rsp_t)
    ) u_channel (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .issue_valid_i(issue_valid[c]),
      .issue_ready_o(ready_o[c]),
      .issue_bank_i(issue_bank[c]),
      .issue_req_i(issue_req[c]),
      .rsp_valid_o(rsp_valid_o[c]),
      .rsp_o(rsp_o[c]),
      .busy_o(busy_o[c]),
      .bank_o(channel_bank[c]),
      .bank_req_valid_o(channel_req_valid[c]),
      .bank_req_o(channel_req[c]),
      .bank_req_ready_i(bank_req_ready_i),
      .bank_rsp_valid_i(bank_rsp_valid_i),
      .bank_rsp_i(bank_rsp_i)
    );
  end

  // cleanup settles go straight to the banks while both channels are idle
  always_comb begin
    bank_req_valid_o = channel_req_valid[0] | channel_req_valid[1] | cleanup_valid_i;
    for (int b = 0; b < BANKS; b++) begin
      if (cleanup_valid_i[b]) begin
        bank_req_o[b] = cleanup_req_i[b];
      end else if (channel_req_valid[1][b]) begin
        bank_req_o[b] = channel_req[1];
      end else begin
        bank_req_o[b] = channel_req[0];
      end
    end
  end

`ifndef SYNTHESIS
  one_access_per_bank_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    busy_o[0] && busy_o[1] |-> (channel_bank[0] != channel_bank[1]));
  one_request_per_bank_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (channel_req_valid[0] & channel_req_valid[1]) == '0);
  cleanup_alone_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (cleanup_valid_i != '0) |-> (busy_o == '0) && (issue_valid == '0));
  no_command_on_shared_channel_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
    relocation_select_i |-> !command_valid_i[0]);

  // every bank response answers an access that this port issued to that bank
  logic [BANKS-1:0][1:0] accesses_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accesses_open <= '0;
    end else begin
      for (int b = 0; b < BANKS; b++) begin
        accesses_open[b] <= accesses_open[b] + 2'(bank_req_valid_o[b] && bank_req_ready_i[b])
                            - 2'(bank_rsp_valid_i[b]);
      end
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_response
    response_expected_a: assert property (@(posedge clk_i) disable iff (!rst_ni)
      bank_rsp_valid_i[b] |-> (accesses_open[b] != '0));
  end
`endif

endmodule
