// AXI4 read slave for the instruction cache testbench

module tb_icache_slave
  import mnu_pkg::*;
  import tb_icache_pkg::*;
(
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  arvalid_i,
  output logic                  arready_o,
  input  logic [AxiIdW-1:0]     arid_i,
  input  logic [PaW-1:0]        araddr_i,
  output logic                  rvalid_o,
  input  logic                  rready_i,
  output logic [AxiIdW-1:0]     rid_o,
  output logic [AxiDataW-1:0]   rdata_o,
  output logic [1:0]            rresp_o,
  output logic                  rlast_o,
  input  int unsigned           version_i,
  input  int unsigned           error_percent_i
);

  localparam int unsigned Ids = 1 << AxiIdW;

  typedef struct {
    bit valid;
    logic [LineW-1:0] line;
    logic [1:0] start;
    int unsigned version;
    int unsigned sent;
    longint ready_cycle;
    logic [3:0] error_beats;
    logic [3:0][1:0] error_code;
  } burst_t;

  // Knobs set by the test
  int unsigned ready_percent = 70;
  int unsigned stall_percent = 20;
  int unsigned min_latency = 2;
  int unsigned max_latency = 30;
  bit hold_all = 1'b0;
  int unsigned hold_beats[logic [LineW-1:0]];

  burst_t bursts[Ids];
  longint cycle;
  longint unsigned rng = 64'h0dd_ba11;
  int current;
  int unsigned accepted;

  function automatic int unsigned random(int unsigned range);
    return int'(tb_util_pkg::xorshift64(rng) % 64'(range));
  endfunction

  function automatic int unsigned allowed_beats(logic [LineW-1:0] line);
    if (hold_all) return 0;
    if (hold_beats.exists(line)) return hold_beats[line];
    return 4;
  endfunction

  task automatic clear();
    for (int i = 0; i < Ids; i++) bursts[i].valid = 0;
    current = -1;
    arready_o = 1'b0;
    rvalid_o = 1'b0;
    rid_o = '0;
    rdata_o = '0;
    rresp_o = '0;
    rlast_o = 1'b0;
  endtask

  // Drive after each rising edge, sample at the falling edge
  initial begin
    cycle = 0;
    accepted = 0;
    clear();
    forever begin
      @(posedge clk_i);
      #1;
      cycle++;
      if (!rst_ni) begin
        clear();
        continue;
      end

      arready_o = random(100) < ready_percent;

      // Keep a beat that was not taken, else choose a ready burst
      if (!(rvalid_o && !rready_i)) begin
        automatic int candidates[$];
        rvalid_o = 1'b0;
        current = -1;
        for (int i = 0; i < Ids; i++) begin
          if (bursts[i].valid && cycle >= bursts[i].ready_cycle
              && bursts[i].sent < allowed_beats(bursts[i].line)) begin
            candidates.push_back(i);
          end
        end
        if (candidates.size() != 0 && random(100) >= stall_percent) begin
          automatic int unsigned beat;
          current = candidates[random(candidates.size())];
          beat = (bursts[current].start + bursts[current].sent) % 4;
          rvalid_o = 1'b1;
          rid_o = AxiIdW'(current);
          rdata_o = beat_data({bursts[current].line, 2'(beat)}, bursts[current].version);
          rresp_o = bursts[current].error_beats[beat] ? bursts[current].error_code[beat] : 2'b00;
          rlast_o = bursts[current].sent == 3;
        end
      end

      @(negedge clk_i);
      if (!rst_ni) continue;

      // Retire a sent beat
      if (rvalid_o && rready_i) begin
        bursts[current].sent++;
        if (bursts[current].sent == 4) begin
          bursts[current].valid = 0;
        end
      end

      // Take a new burst
      if (arvalid_i && arready_o) begin
        automatic burst_t burst;
        burst.valid = 1;
        burst.line = araddr_i[PaW-1:6];
        burst.start = araddr_i[5:4];
        burst.version = version_i;
        burst.sent = 0;
        burst.ready_cycle = cycle + min_latency + random(max_latency - min_latency + 1);
        burst.error_beats = '0;
        for (int h = 0; h < 2; h++) begin
          if (half_error(burst.line, h[0], error_percent_i)) begin
            // Fail one or both beats of the half
            case (random(3))
              0: burst.error_beats[2*h] = 1'b1;
              1: burst.error_beats[2*h+1] = 1'b1;
              default: burst.error_beats[2*h+:2] = 2'b11;
            endcase
          end
        end
        for (int b = 0; b < 4; b++) burst.error_code[b] = random(2) != 0 ? 2'b10 : 2'b11;
        bursts[arid_i] = burst;
        accepted++;
      end
    end
  end

endmodule
