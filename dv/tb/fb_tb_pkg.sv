package fb_tb_pkg;

  string test_name = "unnamed";
  int unsigned error_count = 0;
  int unsigned error_print_limit = 40;

  function automatic void fail(input string where, input string what);
    error_count++;
    if (error_count <= error_print_limit) begin
      $display("ERROR %0t %s: %s", $time, where, what);
    end
    if (error_count == error_print_limit + 1) begin
      $display("ERROR %0t further errors not printed", $time);
    end
  endfunction

  function automatic void note(input string where, input string what);
    $display("NOTE %0t %s: %s", $time, where, what);
  endfunction

  function automatic int unsigned rand_range(input int unsigned low, input int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(input int unsigned percent);
    if (percent == 0) return 1'b0;
    if (percent >= 100) return 1'b1;
    return ($urandom % 100) < percent;
  endfunction

  // beat file: 32 hex digits a beat, last beat of a packet marked either by a leading 1 in a 33-digit line or
  // by a trailing L
  function automatic int load_beats(input string path, ref logic [127:0] data[$], ref bit last[$]);
    int fd;
    int count = 0;
    string line;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail("load_beats", {"cannot open ", path});
      return -1;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      string word;
      string marker;
      logic [127:0] value;
      bit is_last;
      marker = "";
      word   = "";
      // one simulator reports end of input when the marker is absent, so the word itself is tested
      void'($sscanf(line, "%s %s", word, marker));
      if (word.len() == 0) continue;
      if (word.len() == 33) begin
        is_last = (word.substr(0, 0) == "1");
        word = word.substr(1, 32);
      end else begin
        is_last = (marker == "L");
      end
      // atohex gives only 32 bits, so the beat is scanned instead
      if ($sscanf(word, "%h", value) != 1) begin
        fail("load_beats", {"bad beat in ", path, ": ", word});
        continue;
      end
      data.push_back(value);
      last.push_back(is_last);
      count++;
    end
    $fclose(fd);
    return count;
  endfunction

  // pixel file: a line "W H B", then one pixel a line in hex
  function automatic int load_pixels(input string path, ref int unsigned pixels[], output int width, output int height,
                                     output int bits);
    int fd;
    int count = 0;
    string line;
    width = 0;
    height = 0;
    bits = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      fail("load_pixels", {"cannot open ", path});
      return -1;
    end
    if ($fgets(line, fd) <= 0 || $sscanf(line, "%d %d %d", width, height, bits) != 3) begin
      fail("load_pixels", {"no size line in ", path});
      $fclose(fd);
      return -1;
    end
    pixels = new[width * height];
    while (count < width * height && $fgets(
        line, fd
    ) > 0) begin
      int unsigned value;
      if ($sscanf(line, "%h", value) != 1) continue;
      pixels[count] = value;
      count++;
    end
    $fclose(fd);
    if (count != width * height)
      fail("load_pixels", $sformatf("%s holds %0d pixels of %0d", path, count, width * height));
    return count;
  endfunction

  // closing line read by the test runner
  function automatic void report_result(input string extra);
    if (error_count == 0) begin
      $display("PASS %s %s", test_name, extra);
    end else begin
      $display("FAIL %s %0d errors %s", test_name, error_count, extra);
    end
  endfunction

endpackage
