module stn_axi_mem #(
    parameter ADDR_WIDTH = 32
) (
    input  logic                  clk,
    input  logic                  rst_n,

    input  logic                  arvalid,
    output logic                  arready,
    input  logic [ADDR_WIDTH-1:0] araddr,
    input  logic [7:0]            arlen,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [127:0]          rdata,
    output logic [1:0]            rresp,
    output logic                  rlast,

    input  logic                  awvalid,
    output logic                  awready,
    input  logic [ADDR_WIDTH-1:0] awaddr,
    input  logic [7:0]            awlen,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [127:0]          wdata,
    input  logic                  wlast,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [1:0]            bresp
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  typedef struct {
    longint unsigned beat;  // address / 16
    int              beats;
    longint unsigned due;
    bit              error;
  } burst_t;

  typedef struct {
    longint unsigned due;
    bit              error;
  } resp_t;

  // SETTINGS
  int unsigned rd_lat_min = 50;
  int unsigned rd_lat_max = 300;
  int unsigned r_gap_pct = 0;
  int unsigned ar_stall_pct = 10;  // not in the default plusargs, so on unless a case sets it
  int unsigned aw_stall_pct = 0;
  int unsigned wr_stall_pct = 0;
  int unsigned b_lat_min = 1;
  int unsigned b_lat_max = 20;
  int unsigned seed = 2;

  // STORAGE AND ERROR INJECTION
  logic [127:0] mem[longint unsigned];
  int unsigned read_count[longint unsigned];
  int unsigned write_count[longint unsigned];
  int unsigned read_error_at[longint unsigned][$];
  int unsigned write_error_at[longint unsigned][$];

  // QUEUES
  burst_t read_q[$];
  burst_t write_q[$];
  logic [127:0] wdata_q[$];
  bit wlast_q[$];
  resp_t b_q[$];
  longint unsigned cycle;
  int read_beat;
  int write_beat;
  int errors;
  int unsigned rng;

  // Generator seeded from the plusarg, so the traffic does not depend on the simulator's seed
  function automatic int unsigned next_random();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned uniform(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + next_random() % (high - low + 1);
  endfunction

  function automatic bit stall(int unsigned percent);
    return (next_random() % 100) < percent;
  endfunction

  // Unwritten beats read as a hash of their address
  function automatic logic [127:0] pattern(longint unsigned beat);
    logic [127:0] value;
    logic [63:0] state;
    state = beat * 64'h9E37_79B9_7F4A_7C15 + 64'h6A09_E667_F3BC_C908;
    for (int i = 0; i < 2; i++) begin
      state ^= state >> 29;
      state *= 64'hBF58_476D_1CE4_E5B9;
      state ^= state >> 32;
      value[64*i+:64] = state;
    end
    return value;
  endfunction

  function automatic logic [127:0] peek(longint unsigned addr);
    longint unsigned beat = addr >> 4;
    if (mem.exists(beat)) return mem[beat];
    return pattern(beat);
  endfunction

  function automatic void poke(longint unsigned addr, logic [127:0] value);
    mem[addr>>4] = value;
  endfunction

  function automatic void arm_read_error(longint unsigned addr, int unsigned occurrence);
    read_error_at[addr>>4].push_back(occurrence);
  endfunction

  function automatic void arm_write_error(longint unsigned addr, int unsigned occurrence);
    write_error_at[addr>>4].push_back(occurrence);
  endfunction

  function automatic bit hit(int unsigned list[$], int unsigned count);
    foreach (list[i]) if (list[i] == count) return 1;
    return 0;
  endfunction

  function automatic bit count_read(longint unsigned beat);
    if (!read_count.exists(beat)) read_count[beat] = 0;
    read_count[beat]++;
    return read_error_at.exists(beat) && hit(read_error_at[beat], read_count[beat]);
  endfunction

  function automatic bit count_write_burst(longint unsigned first, int beats);
    bit error = 0;
    for (int i = 0; i < beats; i++) begin
      longint unsigned beat = first + longint'(i);
      if (!write_count.exists(beat)) write_count[beat] = 0;
      write_count[beat]++;
      if (write_error_at.exists(beat) && hit(write_error_at[beat], write_count[beat])) error = 1;
    end
    return error;
  endfunction

  function automatic int check_expected(string path);
    int fd;
    int code;
    int mismatches = 0;
    int lines = 0;
    longint unsigned addr;
    logic [127:0] expected;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $error("cannot open %s", path);
      return 1;
    end
    while ($fgets(line, fd) > 0) begin
      code = $sscanf(line, "%h %h", addr, expected);
      if (code != 2) continue;
      lines++;
      if (peek(addr) !== expected) begin
        mismatches++;
        if (mismatches <= 10)
          $error("memory mismatch at %h: expected %032h, seen %032h", addr, expected, peek(addr));
      end
    end
    $fclose(fd);
    $display("memory check: %0d beats compared, %0d mismatches", lines, mismatches);
    return mismatches;
  endfunction

  initial begin
    void'($value$plusargs("rd_lat_min=%d", rd_lat_min));
    void'($value$plusargs("rd_lat_max=%d", rd_lat_max));
    void'($value$plusargs("r_gap_pct=%d", r_gap_pct));
    void'($value$plusargs("ar_stall_pct=%d", ar_stall_pct));
    void'($value$plusargs("aw_stall_pct=%d", aw_stall_pct));
    void'($value$plusargs("wr_stall_pct=%d", wr_stall_pct));
    void'($value$plusargs("b_lat_min=%d", b_lat_min));
    void'($value$plusargs("b_lat_max=%d", b_lat_max));
    void'($value$plusargs("mem_seed=%d", seed));
    rng = seed * 32'h2545_F491 + 32'h9E37_79B9;
    if (rng == 0) rng = 1;
    errors = 0;
  end

  // CHANNELS
  // Transfers are taken from the values sampled at the edge, then the outputs for the next
  // cycle are chosen. Reset drops every burst in flight but keeps the storage and the counts.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q.delete();
      write_q.delete();
      wdata_q.delete();
      wlast_q.delete();
      b_q.delete();
      read_beat = 0;
      write_beat = 0;
      arready <= 1'b0;
      awready <= 1'b0;
      wready  <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      rresp   <= RESP_OKAY;
      rdata   <= '0;
      bvalid  <= 1'b0;
      bresp   <= RESP_OKAY;
    end else begin
      cycle++;

      // READ ADDRESS
      if (arvalid && arready) begin
        burst_t burst;
        burst.beat  = longint'(araddr) >> 4;
        burst.beats = int'(arlen) + 1;
        burst.due   = cycle + longint'(uniform(rd_lat_min, rd_lat_max));
        burst.error = 0;
        if (read_q.size() > 0 && read_q[$].due > burst.due) burst.due = read_q[$].due;
        read_q.push_back(burst);
      end
      arready <= !stall(ar_stall_pct);

      // READ DATA
      if (rvalid && rready) begin
        read_beat++;
        if (read_beat == read_q[0].beats) begin
          void'(read_q.pop_front());
          read_beat = 0;
        end
      end
      // A gap draws a number only when gaps are on, so the traffic of existing seeds is kept
      if (read_q.size() > 0 && read_q[0].due <= cycle && !(rvalid && !rready) &&
          !(r_gap_pct > 0 && stall(r_gap_pct))) begin
        longint unsigned beat;
        bit error;
        beat  = read_q[0].beat + longint'(read_beat);
        error = count_read(beat);
        rvalid <= 1'b1;
        rlast  <= (read_beat == read_q[0].beats - 1);
        rresp  <= error ? RESP_SLVERR : RESP_OKAY;
        rdata  <= error ? {next_random(), next_random(), next_random(), next_random()} : peek(beat << 4);
      end else if (!(rvalid && !rready)) begin
        rvalid <= 1'b0;
        rlast  <= 1'b0;
      end

      // WRITE ADDRESS AND DATA
      if (awvalid && awready) begin
        burst_t burst;
        burst.beat  = longint'(awaddr) >> 4;
        burst.beats = int'(awlen) + 1;
        burst.due   = 0;
        burst.error = count_write_burst(burst.beat, burst.beats);
        write_q.push_back(burst);
      end
      if (wvalid && wready) begin
        wdata_q.push_back(wdata);
        wlast_q.push_back(wlast);
      end
      while (write_q.size() > 0 && wdata_q.size() > 0) begin
        resp_t response;
        mem[write_q[0].beat + longint'(write_beat)] = wdata_q.pop_front();
        void'(wlast_q.pop_front());
        write_beat++;
        if (write_beat == write_q[0].beats) begin
          response.due   = cycle + longint'(uniform(b_lat_min, b_lat_max));
          response.error = write_q[0].error;
          if (b_q.size() > 0 && b_q[$].due > response.due) response.due = b_q[$].due;
          b_q.push_back(response);
          void'(write_q.pop_front());
          write_beat = 0;
        end
      end
      awready <= !stall(aw_stall_pct);
      wready  <= !stall(wr_stall_pct);

      // WRITE RESPONSE
      if (bvalid && bready) void'(b_q.pop_front());
      if (!(bvalid && !bready)) begin
        if (b_q.size() > 0 && b_q[0].due <= cycle) begin
          bvalid <= 1'b1;
          bresp  <= b_q[0].error ? RESP_SLVERR : RESP_OKAY;
        end else begin
          bvalid <= 1'b0;
        end
      end
    end
  end

  function automatic string describe();
    return $sformatf("%0d read bursts (rvalid %b rready %b), %0d write bursts waiting for data, %0d responses",
                     read_q.size(), rvalid, rready, write_q.size(), b_q.size());
  endfunction

  function automatic bit busy();
    return read_q.size() > 0 || write_q.size() > 0 || b_q.size() > 0;
  endfunction

endmodule
