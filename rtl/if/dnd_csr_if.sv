// Configuration from the register block and status and events back to it
interface dnd_csr_if #(
    parameter int NUM_PORTS = dnd_pkg::NUM_PORTS
);
  import dnd_pkg::*;

  // Configuration
  port_cfg_t                       port_cfg     [NUM_PORTS];
  loop_cfg_t                       loop_cfg;
  gate_cfg_t                       gate_cfg;
  hold_cfg_t                       hold_cfg;
  sel_cfg_t                        sel_cfg;
  tick_cfg_t                       tick_cfg;
  regen_cfg_t                      regen_cfg;
  sw_cmd_t                         sw_cmd;
  logic                            sw_step_busy;

  // Ingress
  rx_events_t                      rx_events    [NUM_PORTS];

  // Servo
  servo_events_t                   servo_events;
  loop_mode_e                      mode;
  logic                            src_valid;
  logic          [     PORT_W-1:0] src_port;
  pbo_t                            pbo;
  logic          [     QUAL_W-1:0] own_quality;
  logic          [HOLD_FILL_W-1:0] hold_fill;

  // Selector
  logic          [  NUM_PORTS-1:0] port_failed;

  // Regenerator
  logic                            tx_sent;
  logic          [  NUM_PORTS-1:0] tx_commit;
  logic          [  NUM_PORTS-1:0] tx_refuse;

  modport regs(
      output port_cfg, loop_cfg, gate_cfg, hold_cfg, sel_cfg, tick_cfg, regen_cfg, sw_cmd,
      input sw_step_busy, rx_events, servo_events, mode, src_valid, src_port, pbo, own_quality,
      input hold_fill, port_failed, tx_sent, tx_commit, tx_refuse
  );
  modport ingress(input port_cfg, output rx_events);
  modport servo(
      input port_cfg, loop_cfg, sw_cmd,
      output sw_step_busy, servo_events, mode, src_valid, src_port, pbo, own_quality, hold_fill
  );
  modport gate(input gate_cfg);
  modport filter(input loop_cfg);
  modport holdover(input hold_cfg);
  modport select(input port_cfg, sel_cfg, output port_failed);
  modport tick(input tick_cfg);
  modport regen(input regen_cfg, own_quality, output tx_sent, tx_commit, tx_refuse);
endinterface
