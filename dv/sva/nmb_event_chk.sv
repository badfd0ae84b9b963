// Event store checker

module nmb_event_chk
  import nmb_cfg::*;
  import nmb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   evt_valid,
    input event_t evt,
    input logic   evt_ready,

    input logic [COLLARS_PER_GROUP-1:0] pending,
    input logic [COLLARS_PER_GROUP-1:0] reopened,
    input logic [COLLARS_PER_GROUP-1:0] chosen_hot,
    input logic [         COLLAR_W-1:0] chosen_index,
    input logic                         loaded_output,
    input logic                         loaded_pointer,
    input logic                         loaded_pending,
    input logic                         loaded_stay,
    input logic                         loaded_next
);

  default clocking @(posedge clk);
  endclocking

  // An offered event stays until the node takes it
  a_offer_held :
  assert property (disable iff (!rst_n) evt_valid && !evt_ready |=> evt_valid && $stable(evt))
  else $error("event store: offered event changed before it was taken");

  a_event_counted :
  assert property (disable iff (!rst_n) evt_valid |-> evt.count != '0)
  else $error("event store: event offered without a fail");

  // The copies of the load decision agree
  a_loaded_copies :
  assert property (disable iff (!rst_n)
      loaded_pointer == loaded_output && loaded_pending == loaded_output &&
      loaded_stay == loaded_output && loaded_next == loaded_output)
  else $error("event store: copies of the load decision differ");

  // The pointer names one memory, and only a pending memory is reopened
  a_pointer_one :
  assert property (disable iff (!rst_n) $onehot(chosen_hot) && chosen_hot[chosen_index])
  else $error("event store: round-robin pointer not one-hot");

  a_reopened_pending :
  assert property (disable iff (!rst_n) $onehot0(reopened) && ((reopened & ~pending) == '0))
  else $error("event store: entry reopened without a pending event");

endmodule

bind nmb_event nmb_event_chk u_event_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .evt_valid     (evt_valid),
    .evt           (evt),
    .evt_ready     (evt_ready),
    .pending       (pending),
    .reopened      (reopened),
    .chosen_hot    (chosen_hot),
    .chosen_index  (chosen_index),
    .loaded_output (loaded_output),
    .loaded_pointer(loaded_pointer),
    .loaded_pending(loaded_pending),
    .loaded_stay   (loaded_stay),
    .loaded_next   (loaded_next)
);
