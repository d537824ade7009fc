// ============================================================================
// lq_case_file.svh : reader for generated frame case files
// ============================================================================

class lq_case_file;

  static function int nibble(byte character);
    if (character >= "0" && character <= "9") return character - "0";
    if (character >= "a" && character <= "f") return character - "a" + 10;
    if (character >= "A" && character <= "F") return character - "A" + 10;
    return -1;
  endfunction

  static function void split(string text, ref string words[$], input byte separator = " ");
    string word = "";
    words.delete();
    for (int i = 0; i < text.len(); i++) begin
      byte character = text[i];
      if (character == separator || (separator == " " && (character == 8'h09 || character == 8'h0A || character == 8'h0D))) begin
        if (word != "") words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(character)};
      end
    end
    if (word != "") words.push_back(word);
  endfunction

  // Reads "a:b" or "a" into two integers, b defaulting to -1.
  static function void pair(string text, output int first, output int second);
    string parts[$];
    split(text, parts, ":");
    first  = parts.size() > 0 ? parts[0].atoi() : -1;
    second = parts.size() > 1 ? parts[1].atoi() : -1;
  endfunction

  static function void apply_flags(lq_frame frame, string text);
    string items[$];
    frame.flags = text;
    if (text == "-") return;
    split(text, items, ",");
    foreach (items[i]) begin
      string parts [$];
      string value;
      split(items[i], parts, "=");
      value = parts.size() > 1 ? parts[1] : "";
      case (parts[0])
        "badfcs": frame.bad_fcs = 1;
        "rxer":   frame.error_at = value.atoi();
        "cut":    frame.cut_at = value.atoi();
        "pre":    frame.preamble_len = value.atoi();
        "badpre": frame.bad_preamble = 1;
        "nosfd":  frame.no_sfd = 1;
        "gap":    frame.gap = value.atoi();
        "vlan":   pair(value, frame.vid, frame.pcp);
        "svlan":  pair(value, frame.outer_vid, frame.outer_pcp);
        "ptp":    pair(value, frame.ptp_type, frame.ptp_seq);
        default:  ;
      endcase
    end
  endfunction

  // Appends every frame of the file to frames and returns how many were read.
  static function int load(string path, ref lq_frame frames[$]);
    int    file;
    int    count = 0;
    int    line_number = 0;
    string line;
    file = $fopen(path, "r");
    if (file == 0) begin
      lq_tb_log::error("lq_case_file", {"cannot open ", path});
      return 0;
    end
    while (!$feof(
        file
    )) begin
      string   words  [$];
      lq_frame frame;
      string   digits;
      line = "";
      if ($fgets(line, file) == 0) break;
      line_number++;
      split(line, words);
      if (words.size() == 0 || words[0][0] == "#") continue;
      if (words.size() != 3) begin
        lq_tb_log::error("lq_case_file", $sformatf(
                         "%s:%0d: expected name, flags and bytes", path, line_number));
        continue;
      end
      frame  = new(words[0]);
      digits = words[2];
      apply_flags(frame, words[1]);
      if (digits.len() % 2 != 0) begin
        lq_tb_log::error("lq_case_file", $sformatf(
                         "%s:%0d: odd number of hex digits", path, line_number));
        continue;
      end
      for (int i = 0; i < digits.len(); i += 2) begin
        int high = nibble(digits[i]);
        int low = nibble(digits[i+1]);
        if (high < 0 || low < 0) begin
          lq_tb_log::error("lq_case_file", $sformatf("%s:%0d: bad hex digit", path, line_number));
          break;
        end
        frame.data.push_back(8'(high * 16 + low));
      end
      frames.push_back(frame);
      count++;
    end
    $fclose(file);
    return count;
  endfunction

  // Looks the file up under +lq_cases=FOLDER, then dv/tests/cases upwards.
  static function string find(string file_name);
    string folder;
    int    handle;
    if ($value$plusargs("lq_cases=%s", folder)) return {folder, "/", file_name};
    folder = "dv/tests/cases";
    for (int level = 0; level < 8; level++) begin
      handle = $fopen({folder, "/", file_name}, "r");
      if (handle != 0) begin
        $fclose(handle);
        return {folder, "/", file_name};
      end
      folder = {"../", folder};
    end
    return {"dv/tests/cases/", file_name};
  endfunction
endclass
