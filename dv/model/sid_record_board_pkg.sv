package sid_record_board_pkg;
  import sid_pkg::*;

  localparam int RECORD_AXIS_LSB = 96;
  localparam int RECORD_COUNTER_LSB = 112;
  localparam int COUNTER_STATES = 65536;

  typedef struct {
    logic [CAP_RECORD_W-1:0] data;
    longint cycle;
    int unsigned epoch;
    int axis;
    longint order;
    longint same_counter;
  } sid_sent_record_t;

  // Records as the datapath sent them, and the match of a ring read against them. The loop
  // counter of a record is 16 bits wide, so a counter value names many records of a long run:
  // a ring record is matched to the newest record with its counter sent before the ring was
  // read, and every later record of its axis in the ring must be the next one sent.
  class sid_record_board;
    int unsigned history_limit;

    // every record by serial number, oldest dropped past the history limit
    sid_sent_record_t entries[longint];
    longint serial;
    longint oldest;
    longint sent_count[NUM_AXES];

    // serial of the newest record per axis and counter, and per axis and order
    longint newest[int];
    longint by_order[longint];

    // ring read in progress
    longint ring_before;
    bit ring_seen[NUM_AXES];
    bit ring_placed[NUM_AXES];
    longint ring_order[NUM_AXES];
    int ring_records[NUM_AXES];
    int ring_first[NUM_AXES];
    int ring_last[NUM_AXES];
    int ring_errors;
    string message;

    function new(int unsigned history_limit = 1 << 18);
      this.history_limit = history_limit;
      clear();
    endfunction

    function void clear();
      entries.delete();
      newest.delete();
      by_order.delete();
      serial = 0;
      oldest = 0;
      foreach (sent_count[axis]) sent_count[axis] = 0;
      ring_start(-1);
    endfunction

    static function int axis_of(logic [CAP_RECORD_W-1:0] data);
      return int'(data[RECORD_AXIS_LSB+:2]);
    endfunction

    static function int counter_of(logic [CAP_RECORD_W-1:0] data);
      return int'(data[RECORD_COUNTER_LSB+:16]);
    endfunction

    static function longint order_key(int axis, longint order);
      return (longint'(axis) << 48) | order;
    endfunction

    // a record sent by the datapath, in the order sent
    function void add(logic [CAP_RECORD_W-1:0] data, longint cycle, int unsigned epoch = 0);
      sid_sent_record_t entry;
      int key;
      entry.data = data;
      entry.cycle = cycle;
      entry.epoch = epoch;
      entry.axis = axis_of(data);
      entry.order = sent_count[entry.axis];
      key = entry.axis * COUNTER_STATES + counter_of(data);
      entry.same_counter = newest.exists(key) ? newest[key] : -1;
      entries[serial] = entry;
      newest[key] = serial;
      by_order[order_key(entry.axis, entry.order)] = serial;
      sent_count[entry.axis]++;
      serial++;
      while (serial - oldest > longint'(history_limit)) begin
        by_order.delete(order_key(entries[oldest].axis, entries[oldest].order));
        entries.delete(oldest);
        oldest++;
      end
    endfunction

    function int records_sent(int axis);
      return int'(sent_count[axis]);
    endfunction

    // newest record of an axis with a counter, sent before a cycle (any cycle when negative)
    function bit find(int axis, int counter, longint cutoff, output sid_sent_record_t entry);
      longint key;
      int lookup;
      lookup = axis * COUNTER_STATES + counter;
      if (!newest.exists(lookup)) return 1'b0;
      key = newest[lookup];
      while (key >= 0 && entries.exists(key)) begin
        if (cutoff < 0 || entries[key].cycle < cutoff) begin
          entry = entries[key];
          return 1'b1;
        end
        key = entries[key].same_counter;
      end
      return 1'b0;
    endfunction

    // a ring read in age order, of a ring frozen or read before a cycle
    function void ring_start(longint cutoff);
      ring_before = cutoff;
      ring_errors = 0;
      message = "";
      foreach (ring_seen[axis]) begin
        ring_seen[axis] = 1'b0;
        ring_placed[axis] = 1'b0;
        ring_order[axis] = -1;
        ring_records[axis] = 0;
        ring_first[axis] = 0;
        ring_last[axis] = 0;
      end
    endfunction

    // The next record of the ring. Returns 1 when it equals a record sent and is the next one
    // of its axis after the previous ring record of that axis; found is 1 with the sent record
    // in entry whenever a record of equal content was sent, in sequence or not.
    function bit ring_match(logic [CAP_RECORD_W-1:0] data, output bit found,
                            output sid_sent_record_t entry);
      int axis;
      int counter;
      bit in_order;
      bit placed;
      axis = axis_of(data);
      counter = counter_of(data);
      found = 1'b0;
      in_order = 1'b1;
      placed = 1'b0;
      message = "";

      // the record sent after the previous ring record of the axis
      if (ring_placed[axis]) begin
        longint key;
        key = order_key(axis, ring_order[axis] + 1);
        if (by_order.exists(key) && counter_of(entries[by_order[key]].data) == counter) begin
          entry = entries[by_order[key]];
          placed = 1'b1;
          if (entry.data == data) begin
            found = 1'b1;
          end else begin
            message = $sformatf("axis %0d job %0d differs from the record sent", axis, counter);
          end
        end else begin
          in_order = 1'b0;
          if (by_order.exists(key)) begin
            message = $sformatf(
                "axis %0d job %0d follows job %0d in the ring, job %0d was sent next", axis,
                counter, ring_last[axis], counter_of(entries[by_order[key]].data));
          end else begin
            message = $sformatf("axis %0d job %0d follows job %0d in the ring, the last one sent",
                                axis, counter, ring_last[axis]);
          end
        end
      end

      // first record of the axis, or one out of sequence: the newest with its counter
      if (!placed) begin
        if (find(axis, counter, ring_before, entry)) begin
          placed = 1'b1;
          if (entry.data == data) begin
            found = 1'b1;
          end else if (message == "") begin
            message = $sformatf("axis %0d job %0d differs from the record sent", axis, counter);
          end
        end else if (message == "") begin
          message = $sformatf("axis %0d job %0d was never sent", axis, counter);
        end
      end

      if (!ring_seen[axis]) ring_first[axis] = counter;
      ring_seen[axis] = 1'b1;
      ring_placed[axis] = placed;
      if (placed) ring_order[axis] = entry.order;
      ring_last[axis] = counter;
      ring_records[axis]++;
      if (!(found && in_order)) ring_errors++;
      return found && in_order;
    endfunction
  endclass

endpackage
