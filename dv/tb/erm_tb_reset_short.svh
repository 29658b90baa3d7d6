// Short reset pulses in traffic and at power-up, included into erm_tb_top

localparam int SHORT_KINDS = 3;
localparam int SHORT_PULSES = 8;
localparam int SHORT_SEARCH = 150;

// Pulses by the number of rising clk edges seen while rst_n was low
int    power_edges;
int    power_seen;
int    low_edges;
int    short_pulses      [SHORT_KINDS];
int    short_aimed       [SHORT_KINDS];

// First instruction and feeder counts of the last queue, so that a beat
// count can be turned back into an instruction
int    short_queued_from;
int    short_sent_base   [          4];

// Instruction pair found at the reset point, and the ports that took the
// beats that completed it
int    short_pair_first;
string short_cause;

initial begin
  low_edges = 0;
  power_seen = -1;
  short_pair_first = -1;
  short_cause = "";
end

always @(posedge clk) if (rst_n === 1'b0) low_edges++;

function automatic int short_sent(int port);
  case (port)
    0: return u_feed_cmd.sent - short_sent_base[0];
    1: return u_feed_a.sent - short_sent_base[1];
    2: return u_feed_b.sent - short_sent_base[2];
    default: return u_feed_c.sent - short_sent_base[3];
  endcase
endfunction

function automatic int short_beats(int port, int index);
  case (port)
    0: return 1;
    1: return vectors.instr[index].a_count;
    2: return vectors.instr[index].b_count;
    default: return vectors.instr[index].c_count;
  endcase
endfunction

// First instruction with a beat on the port not yet taken after the given
// number of beats
function automatic int short_port_done(int port, int taken);
  int index;
  index = short_queued_from;
  while (index < vectors.instr.size() && taken >= short_beats(port, index)) begin
    taken -= short_beats(port, index);
    index++;
  end
  return index;
endfunction

task automatic short_queue(int first);
  short_queued_from = first;
  short_sent_base = '{u_feed_cmd.sent, u_feed_a.sent, u_feed_b.sent, u_feed_c.sent};
  queue_instrs(first, vectors.instr.size() - first);
endtask

// A C-carrying instruction followed by a c_zero one, with every beat taken
// that the rows of both need to issue back to back, and results of the first
// still to come. Returns the first of the two, or -1.
function automatic int short_pair();
  int first;
  if (short_sent(3) == 0 || short_sent(1) == 0) return -1;
  first = short_port_done(3, short_sent(3) - 1);
  if (first + 1 >= vectors.instr.size() || short_port_done(3, short_sent(3)) <= first) return -1;
  if (cmd_czero(vectors.instr[first].cmd) || !cmd_czero(vectors.instr[first+1].cmd)) return -1;
  if (short_port_done(0, short_sent(0)) <= first + 1) return -1;
  if (short_port_done(1, short_sent(1) - 1) <= first) return -1;
  if (short_port_done(2, short_sent(2)) <= first + 1) return -1;
  if (u_scoreboard.next_instr() < 0 || u_scoreboard.next_instr() > first) return -1;
  return first;
endfunction

// Both a c_zero and a C-carrying instruction taken and not yet finished
function automatic bit short_both_open();
  bit czero;
  bit carry;
  czero = 1'b0;
  carry = 1'b0;
  if (u_scoreboard.next_instr() < 0) return 1'b0;
  for (int i = u_scoreboard.next_instr(); i < short_port_done(0, short_sent(0)); i++) begin
    if (cmd_czero(vectors.instr[i].cmd)) czero = 1'b1;
    else carry = 1'b1;
  end
  return czero && carry;
endfunction

// Waits at a falling edge for a reset point past the threshold, preferably
// the edge after a pair of short_pair became complete. Settles for any c_zero
// and C-carrying instructions in flight after SHORT_SEARCH cycles, and for any
// unfinished result after twice that.
task automatic short_point(int threshold, output bit found, output bit aimed);
  int waited;
  int pair;
  int previous;
  int seen[4];

  waited = 0;
  previous = short_pair();
  seen = '{u_feed_cmd.sent, u_feed_a.sent, u_feed_b.sent, u_feed_c.sent};
  aimed = 1'b0;
  forever begin
    @(negedge clk);
    if (u_scoreboard.done()) break;
    if (u_scoreboard.next_instr() >= threshold) waited++;
    pair = short_pair();
    if (waited > 0 && pair >= 0 && pair != previous) begin
      short_pair_first = pair;
      short_cause = "";
      if (u_feed_cmd.sent != seen[0]) short_cause = {short_cause, " cmd"};
      if (u_feed_a.sent != seen[1]) short_cause = {short_cause, " A"};
      if (u_feed_b.sent != seen[2]) short_cause = {short_cause, " B"};
      if (u_feed_c.sent != seen[3]) short_cause = {short_cause, " C"};
      aimed = 1'b1;
      break;
    end
    if (waited > SHORT_SEARCH && short_both_open()) break;
    if (waited > 2 * SHORT_SEARCH) break;
    previous = pair;
    seen = '{u_feed_cmd.sent, u_feed_a.sent, u_feed_b.sent, u_feed_c.sent};
  end
  found = !u_scoreboard.done();
endtask

// One pulse from the falling edge we stand at. rst_n falls 1 to 34 units
// later, at least 3 units before a rising edge, so that a pulse without an
// edge still lasts 2 units.
task automatic short_pulse(int edges, bit aimed, bit apb_write_first, inout int resend_from);
  int start;
  int to_edge;
  int low_from;
  int seen;
  int restart_at;

  do start = u_fault.pick(1, 34); while (start % 10 inside {3, 4, 5});
  to_edge = (15 - start % 10) % 10;

  #(start) rst_n = 1'b0;
  low_from = low_edges;
  hold_all(1'b1);

  // Resend from the oldest instruction without its TLAST beat
  restart_at = u_scoreboard.next_instr();
  if (restart_at < 0) restart_at = vectors.instr.size();
  resend_from = restart_at;
  if (restart_at < vectors.instr.size()) u_scoreboard.rewind(vectors.instr[restart_at].r_first);
  u_feed_cmd.flush();
  u_feed_a.flush();
  u_feed_b.flush();
  u_feed_c.flush();
  short_queue(restart_at);

  #1 check_quiet("rst_n just fell");
  if (edges == 0) begin
    #(u_fault.pick(1, to_edge - 2)) rst_n = 1'b1;
  end else begin
    repeat (edges) @(posedge clk);
    #1 check_quiet("rst_n low over an edge");
    #(u_fault.pick(1, 7)) rst_n = 1'b1;
  end

  seen = low_edges - low_from;
  if (seen != edges) fail($sformatf("reset pulse meant for %0d edges saw %0d", edges, seen));
  if (seen < SHORT_KINDS) begin
    short_pulses[seen]++;
    if (aimed) short_aimed[seen]++;
  end
  if (aimed)
    $display("reset pulse at cycle %0d over %0d edges, falling %0d units after the edge that %s",
             cycle, seen, start + 5, $sformatf(
             "completed instructions %0d and %0d (beats on%s): resending from instruction %0d",
             short_pair_first, short_pair_first + 1, short_cause, restart_at));
  else
    $display("reset pulse at cycle %0d over %0d edges: resending from instruction %0d", cycle,
             seen, restart_at);

  @(posedge clk);
  @(negedge clk);
  check_quiet("one edge after rst_n rose");
  check_first_cycle(apb_write_first, restart_at);
endtask

// rst_n fell at time 1 with clk held low, and we start at time 0. With no
// edge it rises before the clock starts, else the clock starts and rst_n
// rises after that many edges. Returns where release_reset would.
//
// The outputs are not checked before the first rising edge here. The flops
// on the block's synchronized reset start at random values in simulation, and
// when that reset starts low they never see it fall and take it only at the
// first rising edge of clk. A pulse in traffic does clear the outputs with
// the clock between edges.
task automatic power_up(int edges);
  if (edges == 0) begin
    #3 rst_n = 1'b1;
    u_sink.skip_edge = 1'b1;
    #1 clock_on = 1'b1;
  end else begin
    #2 clock_on = 1'b1;
    repeat (edges) begin
      @(posedge clk);
      #1 check_quiet("rst_n low at power-up");
    end
    #1 rst_n = 1'b1;
  end
  power_seen = low_edges;
  @(posedge clk);
  @(negedge clk);
  check_quiet("one edge after rst_n rose");
endtask

task automatic run_reset_short();
  int count;
  int resend_from;
  int pulses;
  bit found;
  bit aimed;
  string names[SHORT_KINDS];

  count = vectors.instr.size();
  pulses = SHORT_KINDS * SHORT_PULSES;
  resend_from = 0;
  names = '{"no edge", "one edge", "two edges"};
  foreach (short_pulses[kind]) begin
    short_pulses[kind] = 0;
    short_aimed[kind]  = 0;
  end
  if (power_edges < 0) fail("the short reset test needs +powerup");
  if (vectors.proto_expect() != 0) fail("stimulus of the short reset test has protocol errors");

  // First cycle after the power-up pulse
  short_queue(0);
  expect_instrs(0, count);
  check_first_cycle(1'b0, 0);

  for (int pulse = 0; pulse < pulses; pulse++) begin
    short_point(((pulse + 1) * count) / (pulses + 4), found, aimed);
    if (!found) begin
      fail($sformatf("reset point %0d of %0d not reached", pulse + 1, pulses));
      break;
    end
    short_pulse((pulse + int'(seed)) % SHORT_KINDS, aimed, pulse % 2 == 1, resend_from);
  end
  wait_traffic();

  $display("reset pulse at power-up: %0d edges with rst_n low, %s", power_seen,
           power_edges == 0 ? "released before the clock started" : "clock started while low");
  foreach (short_pulses[kind])
    $display("reset pulses in traffic with %s: %0d, %0d of them aimed at c_zero rows after C rows",
             names[kind], short_pulses[kind], short_aimed[kind]);
  if (power_seen != power_edges)
    fail($sformatf("power-up pulse meant for %0d edges saw %0d", power_edges, power_seen));
  foreach (short_pulses[kind]) begin
    if (short_pulses[kind] == 0) fail($sformatf("no reset pulse with %s", names[kind]));
    else if (short_aimed[kind] == 0)
      fail($sformatf("no reset pulse with %s aimed at c_zero rows after C rows",
                     names[kind]));
  end
  check_end_registers(count - resend_from, flags_of(resend_from, count - resend_from), '0);
endtask
