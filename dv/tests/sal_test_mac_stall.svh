// A receiver's MAC holds tready low for longer and longer while three blocks each miss
// one PSN and their NACKs fall due every 20 ticks of a 32-cycle tick. Every block is
// NACKed again soon after each stall ends.
localparam int unsigned MAC_STALL_PRESCALE = 31;
localparam int unsigned MAC_STALL_TICK_CYCLES = MAC_STALL_PRESCALE + 1;
localparam int unsigned MAC_STALL_RETRY = 20;   // ticks
localparam int unsigned MAC_STALL_HOLDOFF = 4;  // ticks
localparam int unsigned MAC_STALL_BLOCKS = 3;
localparam int unsigned MAC_STALL_SLACK = 16;   // ticks for the frame ahead and the timer slot

// Last NACK of node 1 for the block sent at or after the given cycle, 0 when none
function automatic longint unsigned mac_stall_nack(input psn_t block, input longint unsigned from);
  for (int i = network.sent_log.size() - 1; i >= 0; i--) begin
    sal_tb_frame frame;
    frame = network.sent_log[i];
    if (frame.ready_cycle < from) break;
    if (frame.src_node == 1 && frame.opcode() == OPC_NACK && frame.psn() == block) return frame.ready_cycle;
  end
  return 0;
endfunction

task automatic test_mac_stall();
  int unsigned stalls[$] = '{64, 128, 300, 400, 1000};
  psn_t first;
  psn_t block;
  longint unsigned ended;
  int unsigned bound;

  setup(1, 64'd400_000, 64'd3613);
  start();
  producer_on = 1'b0;
  network.log_on = 1'b1;
  plan_tree();
  reg_write(1, REG_PRESCALE, 32'(MAC_STALL_PRESCALE));
  reg_write(1, REG_RETRY_DELAY, 32'(MAC_STALL_RETRY));
  reg_write(1, REG_HOLDOFF, 32'(MAC_STALL_HOLDOFF));
  first = block_base(psn_t'(random.next32()));
  receiver_ring_log2 = 10;
  receiver_group(1, 0, first, 1'b0);
  source_group(0, first, 0, 1);

  // Segments of three blocks, each but one PSN, spaced so that each finds a buffer slot
  for (int unsigned i = 0; i < MAC_STALL_BLOCKS * BLOCK_PSNS; i++) begin
    if (i % BLOCK_PSNS == 10 + 10 * (i / BLOCK_PSNS)) continue;
    model.ring_write(0, first + psn_t'(i), salt_for(0, first + psn_t'(i)));
    model.note_sent(0, first + psn_t'(i));
    network.inject(1, source_frame(0, OPC_DATA, first + psn_t'(i), '0, 0), 64'(i) * 32);
  end
  wait_cycles(MAC_STALL_BLOCKS * BLOCK_PSNS * 32 + 4 * MAC_STALL_RETRY * MAC_STALL_TICK_CYCLES);
  for (int unsigned b = 0; b < MAC_STALL_BLOCKS; b++) begin
    block = first + psn_t'(b * BLOCK_PSNS);
    check(mac_stall_nack(block, 0) != 0, $sformatf("block 0x%06x was never NACKed", block));
  end

  // STALLS
  foreach (stalls[s]) begin
    $display("mac_stall: tready low for %0d ticks from cycle %0d", stalls[s], cycle);
    mac_ready_percent[1] = 0;
    wait_cycles(stalls[s] * MAC_STALL_TICK_CYCLES);
    mac_ready_percent[1] = 100;
    ended = cycle;
    bound = (MAC_STALL_RETRY + 2 * MAC_STALL_HOLDOFF + MAC_STALL_SLACK) * MAC_STALL_TICK_CYCLES;
    wait_cycles(bound);
    for (int unsigned b = 0; b < MAC_STALL_BLOCKS; b++) begin
      block = first + psn_t'(b * BLOCK_PSNS);
      check(mac_stall_nack(block, ended) != 0,
            $sformatf("block 0x%06x not NACKed within %0d cycles after a stall of %0d ticks ended at cycle %0d", block,
                      bound, stalls[s], ended));
    end
  end
  finish();
endtask
