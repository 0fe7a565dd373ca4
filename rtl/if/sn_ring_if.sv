// Control of one ring between sn_csr and sn_cmd
interface sn_ring_if;
  import sn_pkg::*;

  // Registers seen by the sequencer
  logic enable;
  logic layer_switch;
  logic [31:6] base;
  logic [15:0] size;
  logic [15:0] head;
  logic [15:0] tail;
  logic abort;

  // Sequencer state and completions. A complete pulse advances the head.
  logic busy;
  logic complete;
  code_e complete_code;
  logic [31:0] complete_detail;
  logic complete_ring_err;

  modport csr(
      output enable,
      output layer_switch,
      output base,
      output size,
      output head,
      output tail,
      output abort,
      input busy,
      input complete,
      input complete_code,
      input complete_detail,
      input complete_ring_err
  );

  modport cmd(
      input enable,
      input layer_switch,
      input base,
      input size,
      input head,
      input tail,
      input abort,
      output busy,
      output complete,
      output complete_code,
      output complete_detail,
      output complete_ring_err
  );
endinterface
