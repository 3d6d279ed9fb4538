module stn_vec_mon #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter MAX_WIDTH        = 4096,
    parameter SEARCH_RANGE     = 2,
    parameter ADDR_WIDTH       = 32
) (
    input logic clk,
    input logic rst_n,
    input logic [$clog2(MAX_WIDTH/8):0] band_vec_raddr,
    input logic [8:0] me_vec_rdata,
    input logic [7:0] me_vec_rows,
    input logic [7:0] band_vec_done
);

  `include "stn_defs.vh"

  // BLOCK ROW COUNTS
  // Both counts wrap at CNT_W bits, so they are extended here by their increments.
  longint unsigned written;
  longint unsigned released;
  longint unsigned base;  // block rows logged before the last reset
  logic [CNT_W-1:0] rows_last;
  logic [CNT_W-1:0] done_last;

  // READ PIPELINE
  logic read_valid;
  longint unsigned read_row;
  int unsigned read_col;
  bit logged[string];
  int fd;

  initial begin
    string case_dir;
    written  = 0;
    released = 0;
    base     = 0;
    fd       = 0;
    if ($value$plusargs("case_dir=%s", case_dir)) fd = $fopen({case_dir, "/vectors.txt"}, "w");
  end

  // A read names a block row by its parity. The row is taken as the one of the (at most two)
  // written and unreleased block rows with that parity, and a read outside them is ignored.
  function automatic bit resolve(input bit parity, output longint unsigned row);
    for (longint unsigned k = released; k < written && k < released + 2; k++) begin
      if (k[0] == parity) begin
        row = k;
        return 1;
      end
    end
    return 0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base       <= base + written;
      written    <= 0;
      released   <= 0;
      rows_last  <= '0;
      done_last  <= '0;
      read_valid <= 1'b0;
    end else begin
      longint unsigned row;
      bit valid;
      string key;
      logic signed [VEC_W-1:0] dy;
      logic signed [VEC_W-1:0] dx;

      if (read_valid) begin
        key = $sformatf("%0d %0d", read_row, read_col);
        if (!logged.exists(key)) begin
          logged[key] = 1;
          dy = me_vec_rdata[2*VEC_W-1:VEC_W];
          dx = me_vec_rdata[VEC_W-1:0];
          if (fd != 0) begin
            $fdisplay(fd, "%0d %0d %0d %0d %0d", read_row, read_col, dy, dx, me_vec_rdata[2*VEC_W]);
            $fflush(fd);
          end
        end
      end

      valid = resolve(band_vec_raddr[BLOCK_AW], row);
      read_valid <= valid;
      read_row   <= base + row;
      read_col   <= int'(band_vec_raddr[BLOCK_AW-1:0]);

      written   <= written + longint'(CNT_W'(me_vec_rows - rows_last));
      released  <= released + longint'(CNT_W'(band_vec_done - done_last));
      rows_last <= me_vec_rows;
      done_last <= band_vec_done;
    end
  end

endmodule
