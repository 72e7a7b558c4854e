// ============================================================================
// tb_cm_gain_stimulus.svh : random settings, decision streams and resets
// ============================================================================

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  function automatic int between(input int low, input int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Spread over the orders of magnitude of the range
  function automatic int spread(input int low, input int high);
    int width;
    int top;
    width = int'($urandom_range($clog2(high - low + 1)));
    top   = low + (1 << width) - 1;
    return between(low, (top > high) ? high : top);
  endfunction

  function automatic bit chance(input int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic int random_mask();
    case ($urandom_range(
        4
    ))
      0, 1:    return ALL_CHANNELS;
      2:       return int'($urandom_range(ALL_CHANNELS)) | int'($urandom_range(ALL_CHANNELS));
      default: return int'($urandom_range(ALL_CHANNELS));
    endcase
  endfunction

  function automatic int random_weight();
    case ($urandom_range(
        9
    ))
      0, 1:    return 1;
      2:       return WEIGHT_MAX;
      default: return between(1, WEIGHT_MAX);
    endcase
  endfunction

  function automatic int random_value();
    case ($urandom_range(
        9
    ))
      0:       return 0;
      1:       return VALUE_MAX;
      2, 3:    return between(0, VALUE_MAX);
      default: return spread(0, VALUE_MAX);
    endcase
  endfunction

  function automatic gain_cfg_t make_config(
      input int enable, input int edge_energy, input int half, input int low_weight,
      input int high_weight, input int threshold, input int step, input int limit_value);
    gain_cfg_t value;
    value.enable      = NUM_CHAN'(enable);
    value.edge_energy = FEATURE_W'(edge_energy);
    value.half_width  = FEATURE_W'(half);
    value.low_weight  = GAIN_WEIGHT_W'(low_weight);
    value.high_weight = GAIN_WEIGHT_W'(high_weight);
    value.threshold   = GAIN_THRESHOLD_W'(threshold);
    value.step        = GAIN_VALUE_W'(step);
    value.limit       = GAIN_VALUE_W'(limit_value);
    return value;
  endfunction

  // Both window ends inside the energy range
  function automatic int random_half();
    case ($urandom_range(
        9
    ))
      0:       return 1;
      1:       return HALF_MAX;
      default: return spread(1, HALF_MAX);
    endcase
  endfunction

  function automatic int random_edge(input int half);
    case ($urandom_range(
        9
    ))
      0:       return ENERGY_MIN + half;
      1:       return ENERGY_MAX - half;
      default: return between(ENERGY_MIN + half, ENERGY_MAX - half);
    endcase
  endfunction

  function automatic int random_threshold(input int low_weight, input int high_weight);
    int largest;
    largest = larger(low_weight, high_weight);
    case ($urandom_range(
        3
    ))
      0:       return largest;
      1:       return between(largest, smaller(largest + 16, THRESHOLD_MAX));
      default: return spread(largest, THRESHOLD_MAX);
    endcase
  endfunction

  function automatic gain_cfg_t random_config();
    int half;
    int low_weight;
    int high_weight;
    half        = random_half();
    low_weight  = random_weight();
    high_weight = random_weight();
    return make_config(
        random_mask(),
        random_edge(
            half
        ),
        half,
        low_weight,
        high_weight,
        random_threshold(
            low_weight, high_weight
        ),
        spread(
            1, VALUE_MAX
        ),
        random_value()
    );
  endfunction

  function automatic int clip(input longint energy);
    if (energy < longint'(ENERGY_MIN)) begin
      return ENERGY_MIN;
    end
    if (energy > longint'(ENERGY_MAX)) begin
      return ENERGY_MAX;
    end
    return int'(energy);
  endfunction

  // Window ends of the current settings: E_c - H - 1, E_c - H, E_c - 1, E_c,
  // E_c + H - 1 and E_c + H, then the ends of the energy range
  function automatic longint window_point(input int index);
    longint edge_energy;
    longint half;
    edge_energy = longint'($signed(cfg.edge_energy));
    half        = longint'(cfg.half_width);
    case (index)
      0:       return edge_energy - half - 1;
      1:       return edge_energy - half;
      2:       return edge_energy - 1;
      3:       return edge_energy;
      4:       return edge_energy + half - 1;
      5:       return edge_energy + half;
      6:       return longint'(ENERGY_MIN);
      default: return longint'(ENERGY_MAX);
    endcase
  endfunction

  function automatic int pick_energy(input int choice);
    longint edge_energy;
    longint half;
    edge_energy = longint'($signed(cfg.edge_energy));
    half        = longint'(cfg.half_width);
    case (choice)
      LOW:  return clip(edge_energy - half + longint'($urandom_range(int'(half) - 1)));
      HIGH: return clip(edge_energy + longint'($urandom_range(int'(half) - 1)));
      ENDS: return clip(window_point($urandom_range(7)));
      default: begin
        case ($urandom_range(
            19
        ))
          0, 1, 2, 3, 4, 5, 6: return pick_energy(LOW);
          7, 8, 9, 10, 11, 12, 13: return pick_energy(HIGH);
          14, 15: begin
            return clip(window_point($urandom_range(5)) + longint'($urandom_range(4)) - 2);
          end
          16, 17: return clip(edge_energy - 2 * half + longint'($urandom_range(4 * int'(half))));
          default: return between(ENERGY_MIN, ENERGY_MAX);
        endcase
      end
    endcase
  endfunction

  function automatic int pick_class(input int gamma_percent);
    return chance(gamma_percent) ? int'(CLASS_GAMMA) : between(1, NUM_CLASSES - 1);
  endfunction

  // Ports of an edge without a decision, with the other fields random
  function automatic void idle_ports();
    logic [511:0] noise;
    for (int w = 0; w < 16; w++) begin
      noise[32*w+:32] = $urandom();
    end
    decision       = noise[$bits(decision_t)-1:0];
    decision.valid = 1'b0;
    command        = '0;
  endfunction

  function automatic void present(input int ch, input int class_id, input int energy);
    decision.valid                       = 1'b1;
    decision.class_id                    = class_e'(class_id);
    decision.pulse.channel               = CHANNEL_W'(ch);
    decision.pulse.features[FEAT_ENERGY] = FEATURE_W'(energy);
  endfunction

  task automatic next_edge();
    @(negedge clk);
    idle_ports();
  endtask

  task automatic idle(input int edges);
    repeat (edges) next_edge();
  endtask

  // At a falling edge whose next edge finds no decision in the pipeline
  task automatic settle();
    do begin
      next_edge();
    end while (in_flight(
        edge_count + 1
    ));
  endtask

  // The clears of the register block come with the settings: every A when
  // a window or weight setting changes, and the A of each newly enabled channel
  task automatic configure(input gain_cfg_t value);
    logic [NUM_CHAN-1:0] clear;
    settle();
    clear = value.enable & ~cfg.enable;
    if (value.edge_energy != cfg.edge_energy || value.half_width != cfg.half_width ||
        value.low_weight != cfg.low_weight || value.high_weight != cfg.high_weight ||
        value.threshold != cfg.threshold) begin
      clear = '1;
    end
    cfg           = value;
    command.clear = clear;
    if (clear != '0) begin
      next_edge();
    end
  endtask

  task automatic set_base(input int mask, input int value);
    settle();
    for (int c = 0; c < CHANNELS; c++) begin
      if (mask[c]) begin
        base[c] = GAIN_VALUE_W'(value);
      end
    end
  endtask

  task automatic random_bases(input int mask);
    settle();
    for (int c = 0; c < CHANNELS; c++) begin
      if (mask[c]) begin
        base[c] = GAIN_VALUE_W'(random_value());
      end
    end
  endtask

  task automatic send_command(input int reload, input int clear);
    settle();
    command.reload = NUM_CHAN'(reload);
    command.clear  = NUM_CHAN'(clear);
    next_edge();
  endtask

  // A stream of decisions, one edge after another, each present with
  // probability density / 256
  task automatic stream(input int edges, input int density, input int pattern, input int first,
                        input int second, input int gamma_percent, input int choice);
    int ch;
    for (int i = 0; i < edges; i++) begin
      next_edge();
      if ($urandom_range(255) < density) begin
        case (pattern)
          SAME:      ch = first;
          ALTERNATE: ch = (i % 2 == 0) ? first : second;
          default:   ch = $urandom_range(CHANNELS - 1);
        endcase
        present(ch, pick_class(gamma_percent), pick_energy(choice));
      end
    end
  endtask

  // A run of gammas of one channel in one window, on every edge or spread
  task automatic push(input int ch, input int count, input int choice, input bit dense);
    for (int i = 0; i < count; i++) begin
      next_edge();
      if (!dense) begin
        idle($urandom_range(5));
      end
      present(ch, int'(CLASS_GAMMA), pick_energy(choice));
    end
  endtask

  function automatic int random_density();
    case ($urandom_range(
        5
    ))
      0:       return 4;
      1:       return 32;
      2:       return 128;
      3:       return 224;
      default: return 256;
    endcase
  endfunction

  // Reset at a random point of a cycle, with random decisions while it holds
  task automatic pulse_reset(input int hold_edges);
    @(posedge clk);
    case ($urandom_range(
        4
    ))
      0:       #0.1;
      1:       #0.5;
      2:       #0.9;
      3:       #1.3;
      default: #1.7;
    endcase
    rst_n = 1'b0;
    #0.01;
    check(reset_outputs(), $sformatf(
          "just after reset is asserted: G %h A %h limit %b busy %b", gain, accum, limit, busy));
    resets++;
    repeat (hold_edges) begin
      @(negedge clk);
      idle_ports();
      if (chance(70)) begin
        present($urandom_range(CHANNELS - 1), pick_class(60), pick_energy(NEAR));
      end
    end
    @(negedge clk);
    idle_ports();
    rst_n = 1'b1;
  endtask
