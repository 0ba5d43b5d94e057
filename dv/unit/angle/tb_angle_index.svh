  // index check timing, GLITCH 0
  localparam int INDEX_AXIS = 2;
  localparam int INDEX_CPR = 400;
  localparam int INDEX_TOL = 1;
  localparam int INDEX_REFERENCE = 10;
  localparam int INDEX_FIRST = -8;
  localparam int INDEX_LAST = 16;
  localparam int NONE = -100;

  int index_checks;
  int index_cases;
  longint index_pins;

  function automatic int fold(input int value);
    int folded;
    folded = int'(modulo(value, INDEX_CPR));
    return (folded > INDEX_CPR / 2) ? folded - INDEX_CPR : folded;
  endfunction

  task automatic index_drive(input int n);
    logic [1:0] pins;
    pins = quadrature(index_pins);
    enc_a[n] = pins[0];
    enc_b[n] = pins[1];
  endtask

  task automatic index_move(input int n, input int target);
    while (index_pins != target) begin
      @(negedge clk);
      index_pins += (target > index_pins) ? 1 : -1;
      index_drive(n);
      wait_cycles(2);
    end
    wait_cycles(10);
  endtask

  task automatic index_expect(input string name, input int k, input longint actual,
                              input longint expected, input string label);
    index_checks++;
    if (actual != expected)
      fail($sformatf("%s cycle %0d: %s %0d, expected %0d", name, k, label, actual, expected));
  endtask

  // A reference index at 10, then an index at the position with Z rising at the pins in cycle 0,
  // and optionally a second one in cycle 2 after a count in cycle 1. Unused cycles are NONE.
  task automatic index_case(input string name, input int position, input bit second,
                            input int second_step, input int illegal, input bit check_before,
                            input int check_at, input int illegal_off, input int restart_at);
    int n;
    int index_cycle[2];
    int index_position[2];
    int deviation[2];
    bit passes[2];
    bit dropped[2];
    int indexes;
    bit count_flag;
    bit illegal_flag;
    bit check_now;
    bit illegal_now;
    int errors_before;
    n = INDEX_AXIS;
    index_cases++;
    errors_before = errors;

    // reset and the reference index
    override_pins[n] = 1'b1;
    index_pins = 0;
    index_drive(n);
    enc_z[n] = 1'b0;
    configure(n, INDEX_CPR, 2, 0, INDEX_CHECK | ILLEGAL_CHECK | INDEX_TOL, 0, 100000);
    rst_n = 1'b0;
    wait_cycles(5);
    rst_n = 1'b1;
    wait_ready(n);
    index_move(n, INDEX_REFERENCE);
    enc_z[n] = 1'b1;
    wait_cycles(2);
    enc_z[n] = 1'b0;
    wait_cycles(10);
    if (!cfg.enc_status[n][ST_FLAGS][4] || cfg.enc_status[n][ST_INDEX_POS] != INDEX_REFERENCE ||
        cfg.enc_status[n][ST_FLAGS][6:5] != 0 || fault.encoder[n])
      fail($sformatf("%s: reference index not taken cleanly", name));
    index_move(n, position);
    if (cfg.enc_status[n][ST_POSITION] != position)
      fail($sformatf("%s: position %0d, expected %0d", name, cfg.enc_status[n][ST_POSITION],
                     position));
    cfg.cfg[n][ENC_INDEX] = (check_before ? INDEX_CHECK : 0) | ILLEGAL_CHECK | INDEX_TOL;

    // indexes of the case
    indexes = second ? 2 : 1;
    index_cycle[0] = 0;
    index_cycle[1] = 2;
    index_position[0] = position;
    index_position[1] = position + second_step;
    for (int i = 0; i < 2; i++) begin
      deviation[i] = fold(index_position[i] - INDEX_REFERENCE);
      passes[i] = (deviation[i] <= INDEX_TOL) && (deviation[i] >= -INDEX_TOL);
      dropped[i] = (restart_at != NONE) && (restart_at < index_cycle[i] + 6);
    end

    count_flag = 1'b0;
    illegal_flag = 1'b0;
    for (int k = INDEX_FIRST; k <= INDEX_LAST; k++) begin
      int index_pos;
      int index_dev;
      int index_errors;
      @(negedge clk);

      // pins and configuration in cycle k
      if (k == illegal) begin
        index_pins += 2;
        index_drive(n);
      end
      if (k == 0) enc_z[n] = 1'b1;
      if (k == (second ? 1 : 3)) enc_z[n] = 1'b0;
      if (second && k == 1 && second_step != 0) begin
        index_pins += second_step;
        index_drive(n);
      end
      if (second && k == 2) enc_z[n] = 1'b1;
      if (second && k == 4) enc_z[n] = 1'b0;
      if (k == check_at) cfg.cfg[n][ENC_INDEX][24] = !check_before;
      if (k == illegal_off) cfg.cfg[n][ENC_INDEX][26] = 1'b0;
      if (k == illegal_off + 1) cfg.cfg[n][ENC_INDEX][26] = 1'b1;
      if (k == restart_at) cfg.cfg[n][ENC_CPR] = INDEX_CPR + 1;
      #0.1;

      // expected status in cycle k
      index_pos = INDEX_REFERENCE;
      index_dev = 0;
      index_errors = 0;
      for (int i = 0; i < indexes; i++) begin
        check_now = (check_at != NONE && index_cycle[i] + 6 >= check_at) ? !check_before :
            check_before;
        if (k >= index_cycle[i] + 4) index_pos = index_position[i];
        if (!dropped[i] && k >= index_cycle[i] + 7) begin
          index_dev = deviation[i];
          if (!passes[i] && check_now) index_errors++;
        end
      end
      index_expect(name, k, cfg.enc_status[n][ST_INDEX_POS], index_pos, "INDEX_POS");
      index_expect(name, k, $signed(cfg.enc_status[n][ST_INDEX_DEV]), index_dev, "INDEX_DEV");
      index_expect(name, k, cfg.enc_status[n][ST_ERRORS][31:16], index_errors, "INDEX_ERRORS");
      index_expect(name, k, cfg.enc_status[n][ST_ERRORS][15:0],
                   (illegal != NONE && k >= illegal + 4) ? 1 : 0, "ILLEGAL_COUNT");
      index_expect(name, k, cfg.enc_status[n][ST_FLAGS][6], count_flag, "COUNT_ERROR");
      index_expect(name, k, cfg.enc_status[n][ST_FLAGS][5], illegal_flag, "ILLEGAL");
      index_expect(name, k, fault.encoder[n], count_flag || illegal_flag, "fault");

      // flags of cycle k + 1 from the enables and events of cycle k
      check_now = (check_at != NONE && k >= check_at) ? !check_before : check_before;
      illegal_now = (k != illegal_off);
      if (!check_now) count_flag = 1'b0;
      if (!illegal_now) illegal_flag = 1'b0;
      for (int i = 0; i < indexes; i++) begin
        if (!dropped[i] && k + 1 == index_cycle[i] + 7) begin
          if (passes[i]) begin
            count_flag = 1'b0;
            // a check covers the illegal transitions up to its index
            if (illegal_flag && illegal <= index_cycle[i]) illegal_flag = 1'b0;
          end else if (check_now) begin
            count_flag = 1'b1;
          end
        end
      end
      if (illegal_now && k == illegal + 3) illegal_flag = 1'b1;
    end

    // a later index that passes clears what is left
    if (passes[indexes-1] && restart_at == NONE) begin
      enc_z[n] = 1'b1;
      wait_cycles(2);
      enc_z[n] = 1'b0;
      wait_cycles(10);
      index_checks++;
      if (cfg.enc_status[n][ST_FLAGS][6:5] != 0 || fault.encoder[n])
        fail($sformatf("%s: flags 0x%0h after a later passing index", name,
                       cfg.enc_status[n][ST_FLAGS][6:5]));
    end

    if (errors == errors_before) $display("  %s: ok", name);
    else $display("  %s: failed", name);
    override_pins[n] = 1'b0;
  endtask

  task automatic test_index_timing();
    $display("index check timing, CPR %0d, INDEX_TOL %0d, reference at %0d", INDEX_CPR, INDEX_TOL,
             INDEX_REFERENCE);
    index_checks = 0;
    index_cases = 0;

    // an illegal transition d cycles after Z, at the reference
    for (int d = 0; d <= 4; d++)
      index_case($sformatf("pass, illegal at %0d", d), INDEX_REFERENCE, 0, 0, d, 1, NONE, NONE,
                 NONE);
    index_case("pass, illegal at -4", INDEX_REFERENCE, 0, 0, -4, 1, NONE, NONE, NONE);
    index_case("pass at -1", INDEX_REFERENCE - 1, 0, 0, NONE, 1, NONE, NONE, NONE);

    // five counts from the reference
    index_case("fail", INDEX_REFERENCE + 5, 0, 0, NONE, 1, NONE, NONE, NONE);
    for (int d = 0; d <= 4; d++)
      index_case($sformatf("fail, illegal at %0d", d), INDEX_REFERENCE + 5, 0, 0, d, 1, NONE,
                 NONE, NONE);

    // a second index two cycles after the first
    for (int d = 0; d <= 4; d++)
      index_case($sformatf("two passes, illegal at %0d", d), INDEX_REFERENCE, 1, 0, d, 1, NONE,
                 NONE, NONE);
    index_case("fail, then pass", INDEX_REFERENCE + 2, 1, -1, NONE, 1, NONE, NONE, NONE);
    index_case("pass, then fail", INDEX_REFERENCE + 1, 1, 1, NONE, 1, NONE, NONE, NONE);
    index_case("fail, then pass, illegal at 3", INDEX_REFERENCE + 2, 1, -1, 3, 1, NONE, NONE,
               NONE);

    // INDEX_CHECK clear, and changed while a check runs
    index_case("unchecked fail", INDEX_REFERENCE + 5, 0, 0, NONE, 0, NONE, NONE, NONE);
    index_case("unchecked pass, illegal at -4", INDEX_REFERENCE, 0, 0, -4, 0, NONE, NONE, NONE);
    index_case("unchecked pass, illegal at 1", INDEX_REFERENCE, 0, 0, 1, 0, NONE, NONE, NONE);
    for (int k = 5; k <= 7; k++) begin
      index_case($sformatf("fail, INDEX_CHECK set at %0d", k), INDEX_REFERENCE + 5, 0, 0, NONE, 0,
                 k, NONE, NONE);
      index_case($sformatf("fail, INDEX_CHECK clear at %0d", k), INDEX_REFERENCE + 5, 0, 0, NONE,
                 1, k, NONE, NONE);
    end

    // ILLEGAL_CHECK clear for one cycle after an illegal transition
    for (int k = 4; k <= 7; k++)
      index_case($sformatf("pass, illegal at 1, re-arm at %0d", k), INDEX_REFERENCE, 0, 0, 1, 1,
                 NONE, k, NONE);

    // a restart while the check runs
    for (int k = 4; k <= 6; k++)
      index_case($sformatf("fail, restart at %0d", k), INDEX_REFERENCE + 5, 0, 0, NONE, 1, NONE,
                 NONE, k);

    $display("index cases %0d, index checks %0d", index_cases, index_checks);
  endtask
