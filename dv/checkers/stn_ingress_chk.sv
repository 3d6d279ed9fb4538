// Invariants of stn_ingress: padded beats, and the rule its consumer keeps within a row.
module stn_ingress_chk #(
    parameter PIXELS_PER_CLOCK = 4,
    parameter PIXEL_W          = 12
) (
    clk,
    rst_n,
    ing_valid,
    band_ready,
    ing_data,
    ing_eol,
    ing_pad,
    idle_granted
);

    // Assertions sample the reset synchronously through disable iff, which is intended.
    /* verilator lint_off SYNCASYNCNET */

    localparam STREAM_W = PIXELS_PER_CLOCK * PIXEL_W;

    input wire clk;
    input wire rst_n;
    input wire ing_valid;
    input wire band_ready;
    input wire [STREAM_W-1:0] ing_data;
    input wire ing_eol;
    input wire ing_pad;
    input wire idle_granted;  // no open frame, and the head beat is granted a frame

    wire accept = ing_valid && band_ready;

    // ROW STATE AT THE CONSUMER
    logic row_open;  // a beat of the row was taken, its last one not yet
    logic row_padded;  // a padded beat of the row was taken

    always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
            row_open   <= 1'b0;
            row_padded <= 1'b0;
        end else if (accept) begin
            row_open   <= !ing_eol;
            row_padded <= !ing_eol && (row_padded || ing_pad);
        end
    end

    // PADDING
    a_pad_zero :
    assert property (@(posedge clk) disable iff (!rst_n) ing_valid && ing_pad |-> ing_data == '0)
    else $error("stn_ingress: padded beat with data %h", ing_data);

    a_pad_suffix :
    assert property (@(posedge clk) disable iff (!rst_n) ing_valid && row_padded |-> ing_pad)
    else $error("stn_ingress: a beat of the stream follows padding in the same row");

    // CONSUMER
    // The consumer may refuse only a row's first beat. The ingress relies on it to
    // start a granted frame without a test of its output register.
    a_ready_in_row :
    assert property (@(posedge clk) disable iff (!rst_n) ing_valid && row_open |-> band_ready)
    else $error("stn_ingress: band_ready low within a row");

    a_granted_start_free :
    assert property (@(posedge clk) disable iff (!rst_n) idle_granted |-> !ing_valid || band_ready)
    else $error("stn_ingress: a granted frame start waits for the output register");

    // COVERS
    c_pad_row_end :
    cover property (@(posedge clk) disable iff (!rst_n) accept && ing_pad && row_open && !row_padded);

    c_pad_row_start :
    cover property (@(posedge clk) disable iff (!rst_n) accept && ing_pad && !row_open);

    /* verilator lint_on SYNCASYNCNET */

endmodule
