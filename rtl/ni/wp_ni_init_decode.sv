// Address decode to node

module wp_ni_init_decode
  import wp_pkg::*;
#(
    parameter node_table_t NODE_TABLE = default_node_table(2, 2, 1'b0)
) (
    input  logic    [ADDR_W-1:0] addr,
    output decode_t              decode
);

  // Node lists per kind, built at elaboration
  localparam int unsigned NumHbm = kind_count(NODE_TABLE, KIND_HBM);
  localparam int unsigned NumCompute = kind_count(NODE_TABLE, KIND_COMPUTE);
  localparam int unsigned NumPeriph = kind_count(NODE_TABLE, KIND_PERIPH);
  localparam int unsigned NumHost = kind_count(NODE_TABLE, KIND_HOST);
  localparam kind_nodes_t HbmNodes = kind_node_list(NODE_TABLE, KIND_HBM);
  localparam kind_nodes_t ComputeNodes = kind_node_list(NODE_TABLE, KIND_COMPUTE);
  localparam kind_nodes_t PeriphNodes = kind_node_list(NODE_TABLE, KIND_PERIPH);
  localparam node_t HostNode = node_t'(kind_node(NODE_TABLE, KIND_HOST, 0));

  localparam int unsigned TILE_INDEX_W = HBM_SHIFT + 3 - TILE_SHIFT;

  logic [2:0] hbm_index;
  logic [TILE_INDEX_W-1:0] tile_index;
  logic [NODE_W-1:0] node_index;

  assign hbm_index  = addr[HBM_SHIFT+:3];
  assign tile_index = addr[TILE_SHIFT+:TILE_INDEX_W];
  assign node_index = tile_index[NODE_W-1:0];

  // Select the range by the top address bits
  always_comb begin
    decode = '0;
    if (addr[ADDR_W-1]) begin
      decode.hit  = (NumHost != 0);
      decode.node = HostNode;
    end else if (addr[ADDR_W-1:HBM_SHIFT+3] == 4'h0) begin
      decode.hit  = (32'(hbm_index) < NumHbm);
      decode.node = HbmNodes[NODE_W'(hbm_index)];
    end else if (addr[ADDR_W-1:HBM_SHIFT+3] == 4'h4) begin
      decode.hit  = (32'(tile_index) < NumCompute);
      decode.node = (32'(node_index) < MAX_NODES) ? ComputeNodes[node_index] : '0;
    end else if (addr[ADDR_W-1:HBM_SHIFT+3] == 4'h5) begin
      decode.hit  = (32'(tile_index) < NumPeriph);
      decode.node = (32'(node_index) < MAX_NODES) ? PeriphNodes[node_index] : '0;
    end
  end

endmodule
