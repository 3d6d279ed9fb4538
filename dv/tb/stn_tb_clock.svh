typedef enum {
  EXP_BEAT,
  EXP_RESET,
  EXP_DRAIN,
  EXP_ALT
} exp_kind_t;

typedef enum {
  EV_PRESENT,
  EV_ACCEPT,
  EV_OUT_END,
  EV_IRQ_DONE,
  EV_IRQ_ERROR
} event_kind_t;

// An access whose completion cycle is placed relative to a stream event
typedef struct packed {
  int          kind;
  int          target;    // occurrence of the event, counted from reset of the testbench
  int          offset;    // completion edge minus event edge
  bit          write;
  logic [11:0] addr;
  logic [31:0] data;      // write data, or the expected read value
  logic [31:0] mask;
  int          line;
} timed_t;

// CLOCK AND RESET
logic clk = 1'b0;
logic rst_n = 1'b1;
logic [1:0] rst_sync;  // copy of the block's own reset synchronizer
wire block_ready = rst_sync[1];

always #5 clk = !clk;

// Rising edges so far. Sampled after a falling edge it names the last rising edge, and in a
// rising-edge block it is one less than the current edge.
longint cycle = 0;
always @(posedge clk) cycle <= cycle + 1;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) rst_sync <= 2'b00;
  else rst_sync <= {rst_sync[0], 1'b1};
end
