  int kind_count[string];
  string kind_first[string];

  // errors are grouped by the message with every word holding a digit blanked out
  function automatic string error_kind(input string message);
    string kind;
    string word;
    logic digit;
    kind = "";
    word = "";
    digit = 1'b0;
    for (int i = 0; i <= message.len(); i++) begin
      if (i == message.len() || message[i] == " ") begin
        kind = {kind, digit ? "#" : word, " "};
        word = "";
        digit = 1'b0;
      end else begin
        word = {word, string'(message[i])};
        digit |= message[i] >= "0" && message[i] <= "9";
      end
    end
    return kind;
  endfunction

  function automatic void report_kinds();
    foreach (kind_count[kind]) begin
      $display("%s: %0d x %s", NAME, kind_count[kind], kind_first[kind]);
    end
  endfunction

  function automatic void fail(input string message);
    string kind;
    kind = error_kind(message);
    if (!kind_count.exists(kind)) begin
      kind_count[kind] = 0;
      kind_first[kind] = $sformatf("cycle %0d: %s", now, message);
    end
    kind_count[kind]++;
    failures++;
    if (failures == 1) begin
      first_failure = $sformatf("%s cycle %0d: %s", NAME, now, message);
    end
    if (failures <= 20) begin
      $display("ERROR %s cycle %0d: %s", NAME, now, message);
    end
  endfunction

  // random numbers
  function automatic logic [31:0] random32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[63:32] ^ rng_state[31:0];
  endfunction

  function automatic int below(input int limit);
    return int'(random32() % 32'(limit));
  endfunction
