// Repair of single losses, bursts across the PSN wrap, a tail loss, a lost repair
// followed by a lost confirm, and a NACK for a released PSN.
localparam int unsigned LOSS_LENGTH = 1024;
localparam psn_t LOSS_START = 24'hFF_FFE2;
localparam int unsigned LOSS_SEGMENTS = 240;

task automatic loss_drop(input int opcode, input psn_t psn, input int unsigned nth);
  void'(network.add_rule(sal_tb_rule::DROP, 0, 1, opcode, 0, longint'(psn), nth, 1));
endtask

task automatic test_loss();
  int unsigned dropped;
  psn_t lost_repair;
  psn_t released;
  byte unsigned empty[$];
  sal_tb_frame frame;
  int unsigned repairs;
  int unsigned value;
  sal_tb_rule late;

  setup(1, 64'd3_000_000, 64'd808);
  start();
  open_group(0, LOSS_START, LOSS_LENGTH, 1);
  dropped = 0;

  // single loss
  loss_drop(OPC_DATA, LOSS_START + 24'd10, 1);
  dropped++;

  // a burst that spans the wrap
  for (int i = 25; i < 36; i++) begin
    loss_drop(OPC_DATA, LOSS_START + psn_t'(i), 1);
    dropped++;
  end

  // the repair and the confirm of one PSN are lost as well
  lost_repair = LOSS_START + 24'd70;
  loss_drop(OPC_DATA, lost_repair, 1);
  loss_drop(OPC_REPAIR, lost_repair, 1);
  void'(network.add_rule(sal_tb_rule::DROP, 0, 1, OPC_CONFIRM, 0, longint'(block_base(lost_repair)), 1, 1));
  dropped++;

  // one segment twice and one late, which arrives behind four later ones
  void'(network.add_rule(sal_tb_rule::DUPLICATE, 0, 1, OPC_DATA, 0, longint'(psn_add(LOSS_START, 50)), 1, 1));
  late = network.add_rule(sal_tb_rule::DELAY, 0, 1, OPC_DATA, 0, longint'(psn_add(LOSS_START, 60)), 1, 1);
  late.delay = 64'd1200;

  // the last three segments of the burst
  for (int i = LOSS_SEGMENTS - 3; i < int'(LOSS_SEGMENTS); i++) begin
    loss_drop(OPC_DATA, LOSS_START + psn_t'(i), 1);
    dropped++;
  end

  stream(0, LOSS_SEGMENTS);
  wait_done(0, 64'd2_500_000);
  model.final_check(0, 0);
  // the late segment may be repaired before it arrives
  check(model.records_repair[1] == dropped || model.records_repair[1] == dropped + 1,
        $sformatf("%0d PSNs completed by REPAIR, %0d were dropped", model.records_repair[1], dropped));
  stat_read(1, ST_DUPLICATE, value);
  check(value >= 1, "the duplicated segment was not discarded as a duplicate");
  stat_read(0, ST_TX_REPAIR, repairs);
  $display("loss: %0d PSNs dropped, %0d repairs sent", dropped, repairs);
  check(repairs >= dropped, "fewer repairs than losses");
  stat_read(0, ST_TAIL_PROBE, value);
  check(value >= 1, "the tail loss was repaired without a tail probe");

  // NACK FOR A RELEASED PSN
  // Counted, answered by a RELEASED confirm, and the group runs on.
  released = block_base(LOSS_START + 24'd100);
  reg_write(0, REG_IRQ_STATUS, 32'h7);
  frame = sal_tb_frame::build(node_mac(1), node_mac(0), node_ip(1), node_ip(0), UDP_PORT_DEFAULT, 8'd64,
                              OPC_NACK, 0, 0, 0, 1, released, 64'h8000_0000_0000_0001, empty);
  network.inject(0, frame, 0);
  wait_cycles(2000);
  stat_expect(0, ST_RELEASED_ERROR, 1);
  reg_expect(0, REG_IRQ_STATUS, 32'h2, 32'h2, "error interrupt for a released PSN");
  check(model.sent[0][OPC_CONFIRM] != 0, "no CONFIRM answered the NACK");
  stream(0, 40);
  wait_done(0, 64'd500_000);
  model.final_check(0, 0);
  finish();
endtask
