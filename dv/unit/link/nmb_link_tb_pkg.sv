// Link testbench scoreboard

package nmb_link_tb_pkg;

  import nmb_cfg::*;
  import nmb_pkg::*;

  localparam int unsigned DATA_W = max2(DN_W, UP_W);

  typedef logic [DATA_W-1:0] data_t;

  typedef struct {
    int unsigned kind;
    data_t       data;
    int unsigned era;
  } item_t;

  // Stops seen at the centre and at each group, counted from reset
  int unsigned centre_era[NUM_GROUPS];
  int unsigned group_era[NUM_GROUPS];

  // Commands accepted by the link and messages offered by the groups
  item_t issued[NUM_GROUPS][$];
  item_t produced[NUM_GROUPS][$];
  item_t events[NUM_GROUPS][$];

  // Groups offer events only while this is set
  bit events_on = 1'b1;

  int unsigned errors;
  int unsigned executed;
  int unsigned executed_by[NUM_GROUPS];
  int unsigned delivered;
  int unsigned events_made;
  int unsigned events_delivered;
  int unsigned events_dropped;
  int unsigned cancelled;
  int unsigned stops_seen;

  function automatic void sb_fail(string text);
    errors++;
    $error("scoreboard: %s", text);
  endfunction

  // Forget everything, as a reset of the whole link does
  function automatic void sb_reset();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      cancelled += issued[g].size() + produced[g].size();
      events_dropped += events[g].size();
      issued[g].delete();
      produced[g].delete();
      events[g].delete();
      centre_era[g] = 0;
      group_era[g]  = 0;
    end
  endfunction

  function automatic void sb_centre_stop(int unsigned g);
    centre_era[g]++;
    stops_seen++;
  endfunction

  function automatic void sb_group_stop(int unsigned g);
    group_era[g]++;
    if (group_era[g] != centre_era[g]) begin
      sb_fail($sformatf("group %0d saw stop %0d, centre raised %0d", g, group_era[g], centre_era[g]
              ));
    end
  endfunction

  function automatic void sb_issue(int unsigned g, int unsigned kind, data_t data);
    item_t item;
    item.kind = kind;
    item.data = data;
    item.era  = centre_era[g];
    issued[g].push_back(item);
  endfunction

  // A command runs in issue order, in the era it was issued in, and once
  function automatic void sb_execute(int unsigned g, int unsigned kind, data_t data);
    while (issued[g].size() != 0 && issued[g][0].era < group_era[g]) begin
      void'(issued[g].pop_front());
      cancelled++;
    end
    if (issued[g].size() == 0) begin
      sb_fail($sformatf("group %0d ran kind %0d %h that is not outstanding", g, kind, data));
      return;
    end
    if (issued[g][0].kind != kind || issued[g][0].data != data) begin
      sb_fail($sformatf(
              "group %0d ran kind %0d %h, expected kind %0d %h",
              g,
              kind,
              data,
              issued[g][0].kind,
              issued[g][0].data
              ));
      return;
    end
    if (issued[g][0].era != group_era[g]) begin
      sb_fail($sformatf(
              "group %0d ran a command of era %0d in era %0d", g, issued[g][0].era, group_era[g]));
    end
    void'(issued[g].pop_front());
    executed++;
    executed_by[g]++;
  endfunction

  function automatic void sb_produce(int unsigned g, int unsigned kind, data_t data);
    item_t item;
    item.kind = kind;
    item.data = data;
    item.era  = group_era[g];
    produced[g].push_back(item);
  endfunction

  // A message arrives in order, once, and never after a stop of its group
  function automatic void sb_deliver(int unsigned g, int unsigned kind, data_t data);
    while (produced[g].size() != 0 && produced[g][0].era < centre_era[g]) begin
      void'(produced[g].pop_front());
      cancelled++;
    end
    if (produced[g].size() == 0) begin
      sb_fail($sformatf("message kind %0d %h from group %0d was never produced", kind, data, g));
      return;
    end
    if (produced[g][0].kind != kind || produced[g][0].data != data) begin
      sb_fail($sformatf(
              "group %0d delivered kind %0d %h, expected kind %0d %h",
              g,
              kind,
              data,
              produced[g][0].kind,
              produced[g][0].data
              ));
      return;
    end
    if (produced[g][0].era != centre_era[g]) begin
      sb_fail(
          $sformatf(
          "group %0d message of era %0d delivered in era %0d", g, produced[g][0].era, centre_era[g]
          ));
    end
    void'(produced[g].pop_front());
    delivered++;
  endfunction

  function automatic void sb_event(int unsigned g, data_t data);
    item_t item;
    item.kind = int'(UP_EVENT);
    item.data = data;
    item.era  = group_era[g];
    events[g].push_back(item);
    events_made++;
  endfunction

  // An event arrives in order and once. A stop that reaches its group may drop
  // it before the centre has it, but an event the centre holds survives the stop.
  function automatic void sb_deliver_event(int unsigned g, data_t data);
    int found;
    found = -1;
    for (int i = 0; i < events[g].size(); i++) begin
      if (events[g][i].data == data) begin
        found = i;
        break;
      end
    end
    if (found < 0) begin
      sb_fail($sformatf("event %h from group %0d was never made or came twice", data, g));
      return;
    end
    for (int i = 0; i < found; i++) begin
      if (events[g][0].era >= group_era[g]) begin
        sb_fail($sformatf("group %0d event %h skipped without a stop", g, events[g][0].data));
      end
      void'(events[g].pop_front());
      events_dropped++;
    end
    void'(events[g].pop_front());
    events_delivered++;
  endfunction

  // Count events made since the last stop of their group that have not arrived
  function automatic int unsigned sb_events_pending(int unsigned g);
    int unsigned count;
    count = 0;
    for (int i = 0; i < events[g].size(); i++) if (events[g][i].era == group_era[g]) count++;
    return count;
  endfunction

  // Count commands of the current era that have not run
  function automatic int unsigned sb_pending(int unsigned g);
    int unsigned count;
    count = 0;
    for (int i = 0; i < issued[g].size(); i++) if (issued[g][i].era == centre_era[g]) count++;
    return count;
  endfunction

  // Once traffic has drained, everything of the current era has arrived
  function automatic void sb_final();
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (centre_era[g] != group_era[g]) begin
        sb_fail($sformatf(
                "group %0d ended in era %0d, centre in era %0d", g, group_era[g], centre_era[g]));
      end
      for (int i = 0; i < issued[g].size(); i++) begin
        if (issued[g][i].era == centre_era[g]) begin
          sb_fail($sformatf(
                  "group %0d never ran kind %0d %h", g, issued[g][i].kind, issued[g][i].data));
        end
      end
      for (int i = 0; i < events[g].size(); i++) begin
        if (events[g][i].era == group_era[g]) begin
          sb_fail($sformatf("group %0d event %h never delivered", g, events[g][i].data));
        end
      end
      for (int i = 0; i < produced[g].size(); i++) begin
        if (produced[g][i].era == centre_era[g]) begin
          sb_fail($sformatf(
                  "group %0d message kind %0d %h never delivered",
                  g,
                  produced[g][i].kind,
                  produced[g][i].data
                  ));
        end
      end
    end
  endfunction

endpackage
