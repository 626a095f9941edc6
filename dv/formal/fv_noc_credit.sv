// Credit conservation on every link of the mesh

module fv_noc_credit
  import bk_pkg::*;
#(
  parameter int unsigned COLS       = 4,
  parameter int unsigned ROWS       = 4,
  parameter int unsigned FIFO_DEPTH = 4
) (
  input logic clk_i
);

  // Reach into the routers by name, so that no RTL port is added for the check
  for (genvar y = 0; y < ROWS; y++) begin : g_row
    for (genvar x = 0; x < COLS; x++) begin : g_col
      for (genvar dir = 0; dir < NUM_DIRS; dir++) begin : g_dir
        localparam int NEXT_X = (dir == EAST) ? x + 1 : (dir == WEST) ? x - 1 : x;
        localparam int NEXT_Y = (dir == NORTH) ? y + 1 : (dir == SOUTH) ? y - 1 : y;
        localparam int unsigned BACK = (dir + 2) % NUM_DIRS;

        if (NEXT_X >= 0 && NEXT_X < COLS && NEXT_Y >= 0 && NEXT_Y < ROWS) begin : g_link
          logic write;

          assign write = bk_noc.g_row[NEXT_Y].g_col[NEXT_X].u_router.g_input[BACK].u_in_port.wr_ctl_i.valid
              && bk_noc.g_row[NEXT_Y].g_col[NEXT_X].u_router.g_input[BACK].u_in_port.enable_i;

          fv_credit_check #(
            .FIFO_DEPTH(FIFO_DEPTH)
          ) u_check (
            .clk_i(clk_i),
            .rst_ni(bk_noc.g_row[y].g_col[x].u_router.rst_ni),
            .count_i(bk_noc.g_row[y].g_col[x].u_router.u_xbar_out.credit_cnt_o[dir]),
            .link_valid_i(bk_noc.g_row[y].g_col[x].u_router.link_out_ctl_o[dir].valid),
            .write_i(write),
            .pop_i(bk_noc.g_row[NEXT_Y].g_col[NEXT_X].u_router.g_input[BACK].u_in_port.pop_i),
            .credit_i(bk_noc.g_row[NEXT_Y].g_col[NEXT_X].u_router.g_input[BACK].u_in_port.credit_o),
            .occupancy_o()
          );
        end
      end
    end
  end

endmodule
