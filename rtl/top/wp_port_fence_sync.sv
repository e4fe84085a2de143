// Port fence clock and synchronizers

module wp_port_fence_sync #(
    parameter bit HAS_CDC = 1'b1
) (
    input logic clk_noc,
    input logic rst_noc_n,
    input logic tile_clk,
    input logic tile_side_rst_n,
    input logic tile_rst_sync_n,

    // Handshake on the network clock
    input  logic ni_port_fence,
    output logic port_ni_fenced,

    // Handshake on the port clock
    output logic port_clk,
    output logic port_rst_n,
    output logic port_fence_request,
    input  logic port_fence_active
);

  if (HAS_CDC) begin : g_async
    logic unused_tile_rst_sync_n;

    assign port_clk = tile_clk;
    assign unused_tile_rst_sync_n = tile_rst_sync_n;

    // Release the port reset on the tile clock
    wp_rst_sync u_rst_sync (
        .clk        (tile_clk),
        .rst_async_n(tile_side_rst_n),
        .rst_sync_n (port_rst_n)
    );

    // Cross the request to the tile clock and the fence state back
    wp_sync u_request_sync (
        .clk       (tile_clk),
        .rst_n     (port_rst_n),
        .data_async(ni_port_fence),
        .data_sync (port_fence_request)
    );

    wp_sync u_active_sync (
        .clk       (clk_noc),
        .rst_n     (rst_noc_n),
        .data_async(port_fence_active),
        .data_sync (port_ni_fenced)
    );
  end else begin : g_sync
    logic unused_tile;

    assign port_clk = clk_noc;
    assign port_rst_n = rst_noc_n && tile_rst_sync_n;
    assign port_fence_request = ni_port_fence;
    assign port_ni_fenced = port_fence_active;
    assign unused_tile = ^{tile_clk, tile_side_rst_n};
  end

endmodule
