// ============================================================================
// tb_cm_gain_tests.svh : gain tracking unit tests
// ============================================================================

  // ==========================================================================
  // Tests
  // ==========================================================================
  task automatic test_random(input int rounds);
    int density;
    for (int r = 0; r < rounds; r++) begin
      if (r == 0 || chance(75)) begin
        configure(random_config());
      end
      if (chance(50)) begin
        random_bases(random_mask());
      end
      if (chance(60)) begin
        send_command(random_mask(), chance(30) ? random_mask() : 0);
      end else if (chance(30)) begin
        send_command(0, random_mask());
      end
      density = random_density();
      stream(between(100, 1500), density, ANY, 0, 0, 65, NEAR);
      idle($urandom_range(3));
    end
  endtask

  task automatic test_adjacent(input int rounds);
    int low_weight;
    int high_weight;
    int threshold;
    int first;
    int second;
    for (int r = 0; r < rounds; r++) begin
      if (chance(50)) begin
        low_weight  = random_weight();
        high_weight = random_weight();
        threshold   = larger(low_weight, high_weight);
      end else begin
        threshold   = between(1, 8);
        low_weight  = between(1, threshold);
        high_weight = between(1, threshold);
      end
      configure(make_config(
                ALL_CHANNELS,
                random_edge(
                    1000
                ),
                between(
                    200, 1000
                ),
                low_weight,
                high_weight,
                threshold,
                spread(
                    1, 4096
                ),
                chance(
                    70
                ) ? spread(
                    4096, VALUE_MAX
                ) : spread(
                    0, 512)
                ));
      random_bases(ALL_CHANNELS);
      send_command(ALL_CHANNELS, 0);
      first  = $urandom_range(CHANNELS - 1);
      second = (first + 1 + $urandom_range(CHANNELS - 2)) % CHANNELS;
      stream(between(200, 1200), 256, SAME, first, first, 90, NEAR);
      stream(between(200, 1200), 256, ALTERNATE, first, second, 90, NEAR);
      stream(between(100, 400), 200, ALTERNATE, second, first, 80, NEAR);
    end
    check(adjacent_same > 0 && adjacent_steps > 0, $sformatf(
          "no back-to-back steps of one channel (adjacent decisions %0d, steps %0d)",
          adjacent_same,
          adjacent_steps
          ));
  endtask

  task automatic test_edges(input int rounds);
    int half;
    int edge_energy;
    int low_weight;
    int high_weight;
    int threshold;
    int index;
    int count;
    int hits[8];
    longint point;
    foreach (hits[i]) begin
      hits[i] = 0;
    end
    for (int r = 0; r < rounds; r++) begin
      case (r % 6)
        0: begin
          half        = random_half();
          edge_energy = random_edge(half);
        end
        1: begin
          half        = chance(50) ? 1 : spread(1, HALF_MAX);
          edge_energy = ENERGY_MIN + half;
        end
        2: begin
          half        = chance(50) ? 1 : spread(1, HALF_MAX);
          edge_energy = ENERGY_MAX - half;
        end
        3: begin
          half        = HALF_MAX;
          edge_energy = chance(50) ? 0 : -1;
        end
        4: begin
          half        = between(1, 3);
          edge_energy = random_edge(half);
        end
        default: begin
          half        = spread(1, 4096);
          edge_energy = chance(50) ? 0 : between(-8, 8);
        end
      endcase

      // Unequal weights, so A tells the window apart
      low_weight  = between(1, 127);
      high_weight = low_weight + between(1, WEIGHT_MAX - low_weight);
      if (chance(50)) begin
        {low_weight, high_weight} = {high_weight, low_weight};
      end
      threshold = chance(50) ? larger(low_weight, high_weight) :
          spread(larger(low_weight, high_weight), THRESHOLD_MAX);
      configure(make_config(
                chance(
                    80
                ) ? ALL_CHANNELS : random_mask(),
                edge_energy,
                half,
                low_weight,
                high_weight,
                threshold,
                spread(
                    1, VALUE_MAX
                ),
                random_value()
                ));
      if (chance(50)) begin
        random_bases(ALL_CHANNELS);
        send_command(ALL_CHANNELS, 0);
      end
      count = between(50, 400);
      for (int i = 0; i < count; i++) begin
        next_edge();
        if (!chance(20)) begin
          idle($urandom_range(3));
        end
        index = $urandom_range(7);
        point = window_point(index);
        if (point >= longint'(ENERGY_MIN) && point <= longint'(ENERGY_MAX)) begin
          present($urandom_range(CHANNELS - 1), pick_class(85), int'(point));
          if (decision.class_id == CLASS_GAMMA && cfg.enable[decision.pulse.channel]) begin
            hits[index]++;
          end
        end
      end
    end
    foreach (hits[i]) begin
      edge_hits[i] = hits[i];
      check(hits[i] > 0, $sformatf("window point %0d never presented", i));
    end
  endtask

  // G stepped both ways after a lowered M has left it outside its range
  task automatic outside_range(input int ch, input bit above);
    int center;
    int step;
    center = between(2000, 60000);
    step   = between(20, 60);
    configure(make_config(ALL_CHANNELS, 10000, 1000, 4, 4, 4, step, VALUE_MAX));
    set_base(1 << ch, center);
    send_command(1 << ch, 0);
    push(ch, 10, above ? LOW : HIGH, chance(50));
    configure(make_config(ALL_CHANNELS, 10000, 1000, 4, 4, 4, step, between(0, 2 * step)));
    push(ch, 3, above ? LOW : HIGH, chance(50));
    push(ch, 14, above ? HIGH : LOW, chance(50));
    push(ch, 3, above ? LOW : HIGH, chance(50));
  endtask

  task automatic test_limits(input int rounds);
    int ch;
    int step;
    int low_weight;
    int high_weight;
    // Bounds near the live gain, so steps are cut short and stopped
    for (int r = 0; r < rounds; r++) begin
      step        = spread(1, VALUE_MAX);
      low_weight  = random_weight();
      high_weight = chance(50) ? low_weight : random_weight();
      configure(make_config(
                ALL_CHANNELS,
                random_edge(
                    5000
                ),
                between(
                    100, 5000
                ),
                low_weight,
                high_weight,
                larger(
                    low_weight, high_weight
                ),
                step,
                chance(
                    20
                ) ? 0 : spread(
                    0, smaller(4 * step, VALUE_MAX))
                ));
      random_bases(ALL_CHANNELS);
      send_command(ALL_CHANNELS, 0);
      stream(between(100, 400), random_density(), ANY, 0, 0, 90, LOW);
      stream(between(100, 400), random_density(), ANY, 0, 0, 90, HIGH);
      stream(between(100, 400), random_density(), ANY, 0, 0, 90, NEAR);
    end

    // A lowered range with G above it and below it
    for (int r = 0; r < 4; r++) begin
      outside_range($urandom_range(CHANNELS - 1), r % 2 == 0);
    end

    // Ends of the gain range: G_0 = 0 with M = 0, G_0 = 65,535, M = 65,535
    // and S = 65,535
    ch = $urandom_range(CHANNELS - 1);
    configure(make_config(ALL_CHANNELS, 0, 100, 1, 1, 1, between(1, 100), 0));
    set_base(1 << ch, 0);
    send_command(1 << ch, 0);
    push(ch, 4, LOW, 1'b1);
    push(ch, 4, HIGH, 1'b0);
    configure(make_config(ALL_CHANNELS, 0, 100, 1, 1, 1, VALUE_MAX, VALUE_MAX));
    set_base(ALL_CHANNELS, VALUE_MAX);
    send_command(ALL_CHANNELS, 0);
    push(ch, 2, LOW, 1'b1);
    push(ch, 3, HIGH, 1'b1);
    push(ch, 2, LOW, 1'b0);
    configure(make_config(ALL_CHANNELS, 0, 100, 1, 1, 1, VALUE_MAX, 0));
    push(ch, 2, LOW, 1'b1);
    push(ch, 2, HIGH, 1'b1);
    set_base(ALL_CHANNELS, 0);
    configure(make_config(ALL_CHANNELS, 0, 100, 1, 1, 1, VALUE_MAX, VALUE_MAX));
    send_command(ALL_CHANNELS, 0);
    push(ch, 3, LOW, 1'b0);
    push(ch, 3, HIGH, 1'b1);
    set_base(ALL_CHANNELS, between(1, VALUE_MAX - 1));
    send_command(ALL_CHANNELS, 0);
    stream(300, 256, ANY, 0, 0, 90, NEAR);

    // A exactly at +K and -K with K = max(a, b)
    for (int r = 0; r < rounds; r++) begin
      low_weight  = between(2, WEIGHT_MAX);
      high_weight = chance(30) ? 1 : between(1, low_weight);
      if (chance(50)) begin
        {low_weight, high_weight} = {high_weight, low_weight};
      end
      configure(make_config(
                ALL_CHANNELS,
                0,
                1000,
                low_weight,
                high_weight,
                larger(
                    low_weight, high_weight
                ),
                spread(
                    1, 4096
                ),
                VALUE_MAX
                ));
      set_base(ALL_CHANNELS, 32768);
      send_command(0, ALL_CHANNELS);
      stream(between(200, 600), random_density(), ANY, 0, 0, 95, NEAR);
    end
    check(limits_cut > 0 && limits_stopped > 0 && outside_steps > 0 && exact_threshold > 0,
          $sformatf(
          "limit cases missing: cut short %0d, stopped %0d, outside %0d, at +-K %0d",
          limits_cut,
          limits_stopped,
          outside_steps,
          exact_threshold
          ));
  endtask

  task automatic test_commands(input int rounds);
    int        weight;
    int        threshold;
    gain_cfg_t next_value;
    for (int r = 0; r < rounds; r++) begin
      // A driven far from 0, then cleared or reloaded
      weight    = between(1, 16);
      threshold = (r % 4 < 2) ? THRESHOLD_MAX : between(2000, 6000);
      if (r % 2 == 0) begin
        configure(make_config(
                  ALL_CHANNELS, 0, 2000, WEIGHT_MAX, weight, threshold, spread(1, 1024), VALUE_MAX
                  ));
        stream(between(300, 900), 256, ANY, 0, 0, 90, LOW);
      end else begin
        configure(make_config(
                  ALL_CHANNELS, 0, 2000, weight, WEIGHT_MAX, threshold, spread(1, 1024), VALUE_MAX
                  ));
        stream(between(300, 900), 256, ANY, 0, 0, 90, HIGH);
      end
      send_command(0, random_mask());
      present($urandom_range(CHANNELS - 1), int'(CLASS_GAMMA), pick_energy(NEAR));
      stream(between(50, 300), 200, ANY, 0, 0, 80, NEAR);
      random_bases(random_mask());
      send_command(random_mask(), random_mask());
      present($urandom_range(CHANNELS - 1), int'(CLASS_GAMMA), pick_energy(NEAR));
      stream(between(50, 300), 200, ANY, 0, 0, 80, NEAR);

      // Enable mask changes alone
      next_value        = cfg;
      next_value.enable = NUM_CHAN'(random_mask());
      configure(next_value);
      stream(between(100, 400), random_density(), ANY, 0, 0, 80, NEAR);

      // Reset in mid-stream, often with decisions in the pipeline
      stream(between(10, 200), random_density(), ANY, 0, 0, 80, NEAR);
      pulse_reset(between(1, 3));
      stream(between(50, 300), random_density(), ANY, 0, 0, 80, NEAR);
      if (chance(50)) begin
        send_command(ALL_CHANNELS, 0);
      end
    end
    check(far_clears > 0 && resets > 0 && flight_resets > 0, $sformatf(
          "command cases missing: clears far from 0 %0d, resets %0d, with decisions in flight %0d",
          far_clears,
          resets,
          flight_resets
          ));
  endtask

  task automatic test_busy(input int rounds);
    int gaps[int'(BUSY_LAST) + 4];
    int gap;
    foreach (gaps[i]) begin
      gaps[i] = 0;
    end
    configure(random_config());
    random_bases(ALL_CHANNELS);
    send_command(ALL_CHANNELS, 0);
    for (int r = 0; r < rounds; r++) begin
      // Bursts of one to eight decisions, then a gap
      repeat (between(
          1, 8
      )) begin
        next_edge();
        present($urandom_range(CHANNELS - 1), pick_class(50), pick_energy(NEAR));
      end
      gap = between(0, int'(BUSY_LAST) + 3);
      gaps[gap]++;
      idle(gap);
      if (chance(5)) begin
        configure(random_config());
      end
    end
    foreach (gaps[i]) begin
      check(gaps[i] > 0, $sformatf("no gap of %0d edges", i));
    end
  endtask
