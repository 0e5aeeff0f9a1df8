module grl_ct_load
  import grl_pkg::*;
#(
    localparam int unsigned RAM_ADDR_W = $clog2(CT_LIST_DEPTH * 2),
    localparam int unsigned EDGE_W = $bits(edge_t)
) (
    input logic clk,
    input logic rst_n,

    input  logic         [CT_CLIENTS-1:0] client_ct_load_valid,
    input  ct_load_req_t [CT_CLIENTS-1:0] client_ct_load_req,
    output logic         [CT_CLIENTS-1:0] ct_client_load_ready,

    input logic                                              regs_load_hold,
    input logic [CT_BANKS-1:0][CT_CODES-1:0][EDGE_CNT_W-1:0] regs_load_edges,

    output logic [  CT_BANKS-1:0]             load_ram_enable,
    output logic [RAM_ADDR_W-1:0]             load_ram_addr,
    input  logic [  CT_BANKS-1:0][EDGE_W-1:0] ram_load_data,

    output logic          ct_client_beat_valid,
    output ct_load_beat_t ct_client_beat,
    output code_ref_t     load_rec_ref
);

  localparam logic [EDGE_IDX_W-1:0] INDEX_MAX = EDGE_IDX_W'(EDGE_MAX - 1);

  typedef struct packed {
    logic [CT_CLIENT_W-1:0] client;
    code_ref_t code;
    logic first;
    logic last;
    logic [EDGE_IDX_W-1:0] index;
  } issue_t;

  // round robin grant
  logic [CT_CLIENTS-1:0] grant;
  logic [CT_CLIENTS-1:0] pick;
  logic [CT_CLIENT_W-1:0] grant_client;
  logic grant_any;
  logic [CT_CLIENT_W-1:0] last_client_q;
  ct_load_req_t grant_req;
  logic [EDGE_CNT_W-1:0] grant_edges;
  logic [EDGE_IDX_W-1:0] grant_last_index;

  // issue stage
  logic active_q;
  logic [CT_CLIENT_W-1:0] client_q;
  ct_load_req_t req_q;
  logic [EDGE_IDX_W-1:0] index_q;
  logic [EDGE_IDX_W-1:0] last_index_q;
  logic issue_last;
  logic grant_open;
  logic run_q;
  issue_t issue;

  // ram read and beat stages
  logic valid_s1;
  issue_t issue_s1;
  logic valid_s2;
  issue_t issue_s2;
  edge_t edge_s2;

  always_comb begin
    pick = '0;
    grant_client = '0;
    grant_any = 1'b0;
    for (int unsigned client = 0; client < CT_CLIENTS; client++) begin
      if (!grant_any && client_ct_load_valid[client] && CT_CLIENT_W'(client) > last_client_q) begin
        grant_any = 1'b1;
        grant_client = CT_CLIENT_W'(client);
        pick[client] = 1'b1;
      end
    end
    for (int unsigned client = 0; client < CT_CLIENTS; client++) begin
      if (!grant_any && client_ct_load_valid[client]) begin
        grant_any = 1'b1;
        grant_client = CT_CLIENT_W'(client);
        pick[client] = 1'b1;
      end
    end
    grant_any = grant_any && grant_open;
    grant = grant_open ? pick : '0;
  end

  assign grant_req   = client_ct_load_req[grant_client];
  assign grant_edges = regs_load_edges[grant_req.code.bank][grant_req.code.code];

  // a record with no edges still gives one beat, and one past the list size gives the whole list
  always_comb begin
    if (grant_edges == '0) begin
      grant_last_index = '0;
    end else if (grant_edges > EDGE_CNT_W'(EDGE_MAX)) begin
      grant_last_index = INDEX_MAX;
    end else begin
      grant_last_index = EDGE_IDX_W'(grant_edges - 1'b1);
    end
  end

  assign issue_last = active_q && (index_q == last_index_q);
  // ready is combinational, so a flop set after reset keeps requests out while the block is in
  // reset
  assign grant_open = run_q && (!active_q || issue_last) && !regs_load_hold;
  assign ct_client_load_ready = grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
      active_q <= 1'b0;
      last_client_q <= CT_CLIENT_W'(CT_CLIENTS - 1);
    end else begin
      run_q <= 1'b1;
      if (grant_any) begin
        active_q <= 1'b1;
        last_client_q <= grant_client;
      end else if (issue_last) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_q <= '0;
      req_q <= '0;
      last_index_q <= '0;
    end else if (grant_any) begin
      client_q <= grant_client;
      req_q <= grant_req;
      last_index_q <= grant_last_index;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_q <= '0;
    end else if (grant_any) begin
      index_q <= '0;
    end else if (active_q) begin
      index_q <= index_q + 1'b1;
    end
  end

  assign issue.client = client_q;
  assign issue.code   = req_q.code;
  assign issue.first  = (index_q == '0);
  assign issue.last   = issue_last;
  assign issue.index  = index_q;

  always_comb begin
    load_ram_enable = '0;
    load_ram_enable[req_q.code.bank] = active_q;
  end

  assign load_ram_addr = {req_q.list, req_q.code.code, index_q};

  // beat pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= active_q;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (active_q) begin
      issue_s1 <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      issue_s2 <= issue_s1;
      edge_s2  <= ram_load_data[issue_s1.code.bank];
    end
  end

  assign ct_client_beat_valid = valid_s2;
  assign ct_client_beat.client = issue_s2.client;
  assign ct_client_beat.first = issue_s2.first;
  assign ct_client_beat.last = issue_s2.last;
  assign ct_client_beat.index = issue_s2.index;
  assign ct_client_beat.edge_entry = edge_s2;
  assign load_rec_ref = issue_s2.code;

endmodule
