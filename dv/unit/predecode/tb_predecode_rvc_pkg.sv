// RVC reference model

package tb_predecode_rvc_pkg;

  // Base formats, most significant field first
  localparam string LayoutR = "funct7 rs2 rs1 funct3 rd opcode";
  localparam string LayoutI = "imm[11:0] rs1 funct3 rd opcode";
  localparam string LayoutS = "imm[11:5] rs2 rs1 funct3 imm[4:0] opcode";
  localparam string LayoutB = "imm[12|10:5] rs2 rs1 funct3 imm[4:1|11] opcode";
  localparam string LayoutU = "imm[31:12] rd opcode";
  localparam string LayoutJ = "imm[20|10:1|11|19:12] rd opcode";

  localparam bit [6:0] Load = 7'b0000011;
  localparam bit [6:0] LoadFp = 7'b0000111;
  localparam bit [6:0] OpImm = 7'b0010011;
  localparam bit [6:0] OpImm32 = 7'b0011011;
  localparam bit [6:0] Store = 7'b0100011;
  localparam bit [6:0] StoreFp = 7'b0100111;
  localparam bit [6:0] Op = 7'b0110011;
  localparam bit [6:0] Op32 = 7'b0111011;
  localparam bit [6:0] Lui = 7'b0110111;
  localparam bit [6:0] Branch = 7'b1100011;
  localparam bit [6:0] Jalr = 7'b1100111;
  localparam bit [6:0] Jal = 7'b1101111;
  localparam bit [6:0] System = 7'b1110011;

  // One row of the compressed instruction listing
  class rvc_row;
    string name;
    bit [15:0] mask;
    bit [15:0] match;
    string conditions;
    bit imm_signed;
    int imm_of_bit[16];
    int imm_top;
    string layout;
    bit [6:0] opcode;
    bit [2:0] funct3;
    bit [6:0] funct7;
    string rd_source;
    string rs1_source;
    string rs2_source;
    bit [31:0] imm_fixed;
  endclass

  // Split a bit list such as "5:4|9:6|2|3" into bit numbers, most significant first
  function automatic void bit_list(string text, ref int bits[$]);
    string part;
    int start;
    bits.delete();
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == "|") begin
        int colon;
        part = text.substr(start, i - 1);
        colon = -1;
        for (int k = 0; k < part.len(); k++) begin
          if (part[k] == ":") colon = k;
        end
        if (colon < 0) begin
          bits.push_back(part.atoi());
        end else begin
          int high;
          int low;
          high = part.substr(0, colon - 1).atoi();
          low = part.substr(colon + 1, part.len() - 1).atoi();
          for (int b = high; b >= low; b--) bits.push_back(b);
        end
        start = i + 1;
      end
    end
  endfunction

  function automatic void split_words(string text, ref string words[$]);
    int start;
    words.delete();
    start = 0;
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == " ") begin
        if (i > start) words.push_back(text.substr(start, i - 1));
        start = i + 1;
      end
    end
  endfunction

  class rvc_model;
    rvc_row rows[$];

    // Add a row. Immediate text is "s|u SEGMENT ..." with SEGMENT = "instbits=immbits".
    function void add(string name, string pattern, string conditions, string immediate,
                      string layout, bit [6:0] opcode, bit [2:0] funct3, bit [6:0] funct7,
                      string rd_source, string rs1_source, string rs2_source,
                      bit [31:0] imm_fixed = 0);
      rvc_row row;
      string words[$];
      row = new();
      row.name = name;
      for (int i = 0; i < 16; i++) begin
        byte c;
        c = pattern[15 - i];
        row.mask[i] = (c != "?");
        row.match[i] = (c == "1");
        row.imm_of_bit[i] = -1;
      end
      row.conditions = conditions;
      row.imm_top = -1;
      split_words(immediate, words);
      row.imm_signed = (words.size() > 0) && (words[0] == "s");
      for (int w = 1; w < words.size(); w++) begin
        int equal;
        int inst_bits[$];
        int imm_bits[$];
        equal = -1;
        for (int k = 0; k < words[w].len(); k++) begin
          if (words[w][k] == "=") equal = k;
        end
        bit_list(words[w].substr(0, equal - 1), inst_bits);
        bit_list(words[w].substr(equal + 1, words[w].len() - 1), imm_bits);
        if (inst_bits.size() != imm_bits.size()) begin
          $fatal(1, "rvc model: row %s segment %s has unequal widths", name, words[w]);
        end
        foreach (inst_bits[k]) begin
          row.imm_of_bit[inst_bits[k]] = imm_bits[k];
          if (imm_bits[k] > row.imm_top) row.imm_top = imm_bits[k];
        end
      end
      row.layout = layout;
      row.opcode = opcode;
      row.funct3 = funct3;
      row.funct7 = funct7;
      row.rd_source = rd_source;
      row.rs1_source = rs1_source;
      row.rs2_source = rs2_source;
      row.imm_fixed = imm_fixed;
      rows.push_back(row);
    endfunction

    function new();
      // Quadrant 0
      add("c.addi4spn", "000???????????00", "imm!=0", "u 12:5=5:4|9:6|2|3", LayoutI, OpImm, 0, 0,
          "p4_2", "x2", "x0");
      add("c.fld", "001???????????00", "", "u 12:10=5:3 6:5=7:6", LayoutI, LoadFp, 3, 0,
          "p4_2", "p9_7", "x0");
      add("c.lw", "010???????????00", "", "u 12:10=5:3 6:5=2|6", LayoutI, Load, 2, 0,
          "p4_2", "p9_7", "x0");
      add("c.ld", "011???????????00", "", "u 12:10=5:3 6:5=7:6", LayoutI, Load, 3, 0,
          "p4_2", "p9_7", "x0");
      add("c.fsd", "101???????????00", "", "u 12:10=5:3 6:5=7:6", LayoutS, StoreFp, 3, 0,
          "x0", "p9_7", "p4_2");
      add("c.sw", "110???????????00", "", "u 12:10=5:3 6:5=2|6", LayoutS, Store, 2, 0,
          "x0", "p9_7", "p4_2");
      add("c.sd", "111???????????00", "", "u 12:10=5:3 6:5=7:6", LayoutS, Store, 3, 0,
          "x0", "p9_7", "p4_2");

      // Quadrant 1
      add("c.addi", "000???????????01", "", "s 12=5 6:2=4:0", LayoutI, OpImm, 0, 0,
          "r11_7", "r11_7", "x0");
      add("c.addiw", "001???????????01", "rd!=0", "s 12=5 6:2=4:0", LayoutI, OpImm32, 0, 0,
          "r11_7", "r11_7", "x0");
      add("c.li", "010???????????01", "", "s 12=5 6:2=4:0", LayoutI, OpImm, 0, 0,
          "r11_7", "x0", "x0");
      add("c.addi16sp", "011?00010?????01", "imm!=0", "s 12=9 6:2=4|6|8:7|5", LayoutI, OpImm, 0,
          0, "x2", "x2", "x0");
      add("c.lui", "011???????????01", "rd!=2 imm!=0", "s 12=17 6:2=16:12", LayoutU, Lui, 0, 0,
          "r11_7", "x0", "x0");
      add("c.srli", "100?00????????01", "", "u 12=5 6:2=4:0", LayoutI, OpImm, 5, 0,
          "p9_7", "p9_7", "x0");
      add("c.srai", "100?01????????01", "", "u 12=5 6:2=4:0", LayoutI, OpImm, 5, 0,
          "p9_7", "p9_7", "x0", 32'h400);
      add("c.andi", "100?10????????01", "", "s 12=5 6:2=4:0", LayoutI, OpImm, 7, 0,
          "p9_7", "p9_7", "x0");
      add("c.sub", "100011???00???01", "", "", LayoutR, Op, 0, 7'h20, "p9_7", "p9_7", "p4_2");
      add("c.xor", "100011???01???01", "", "", LayoutR, Op, 4, 7'h00, "p9_7", "p9_7", "p4_2");
      add("c.or", "100011???10???01", "", "", LayoutR, Op, 6, 7'h00, "p9_7", "p9_7", "p4_2");
      add("c.and", "100011???11???01", "", "", LayoutR, Op, 7, 7'h00, "p9_7", "p9_7", "p4_2");
      add("c.subw", "100111???00???01", "", "", LayoutR, Op32, 0, 7'h20, "p9_7", "p9_7", "p4_2");
      add("c.addw", "100111???01???01", "", "", LayoutR, Op32, 0, 7'h00, "p9_7", "p9_7", "p4_2");
      add("c.j", "101???????????01", "", "s 12:2=11|4|9:8|10|6|7|3:1|5", LayoutJ, Jal, 0, 0,
          "x0", "x0", "x0");
      add("c.beqz", "110???????????01", "", "s 12:10=8|4:3 6:2=7:6|2:1|5", LayoutB, Branch, 0, 0,
          "x0", "p9_7", "x0");
      add("c.bnez", "111???????????01", "", "s 12:10=8|4:3 6:2=7:6|2:1|5", LayoutB, Branch, 1, 0,
          "x0", "p9_7", "x0");

      // Quadrant 2
      add("c.slli", "000???????????10", "", "u 12=5 6:2=4:0", LayoutI, OpImm, 1, 0,
          "r11_7", "r11_7", "x0");
      add("c.fldsp", "001???????????10", "", "u 12=5 6:2=4:3|8:6", LayoutI, LoadFp, 3, 0,
          "r11_7", "x2", "x0");
      add("c.lwsp", "010???????????10", "rd!=0", "u 12=5 6:2=4:2|7:6", LayoutI, Load, 2, 0,
          "r11_7", "x2", "x0");
      add("c.ldsp", "011???????????10", "rd!=0", "u 12=5 6:2=4:3|8:6", LayoutI, Load, 3, 0,
          "r11_7", "x2", "x0");
      add("c.jr", "1000?????0000010", "rd!=0", "", LayoutI, Jalr, 0, 0, "x0", "r11_7", "x0");
      add("c.mv", "1000??????????10", "rs2!=0", "", LayoutR, Op, 0, 0, "r11_7", "x0", "r6_2");
      add("c.ebreak", "1001000000000010", "", "", LayoutI, System, 0, 0, "x0", "x0", "x0", 1);
      add("c.jalr", "1001?????0000010", "rd!=0", "", LayoutI, Jalr, 0, 0, "x1", "r11_7", "x0");
      add("c.add", "1001??????????10", "rs2!=0", "", LayoutR, Op, 0, 0, "r11_7", "r11_7",
          "r6_2");
      add("c.fsdsp", "101???????????10", "", "u 12:7=5:3|8:6", LayoutS, StoreFp, 3, 0,
          "x0", "x2", "r6_2");
      add("c.swsp", "110???????????10", "", "u 12:7=5:2|7:6", LayoutS, Store, 2, 0,
          "x0", "x2", "r6_2");
      add("c.sdsp", "111???????????10", "", "u 12:7=5:3|8:6", LayoutS, Store, 3, 0,
          "x0", "x2", "r6_2");
    endfunction

    static function bit [4:0] register(string source, bit [15:0] c);
      case (source)
        "r11_7": return c[11:7];
        "r6_2": return c[6:2];
        "p9_7": return 5'd8 + 5'(c[9:7]);
        "p4_2": return 5'd8 + 5'(c[4:2]);
        "x0": return 5'd0;
        "x1": return 5'd1;
        "x2": return 5'd2;
        default: $fatal(1, "rvc model: unknown register source %s", source);
      endcase
      return 0;
    endfunction

    static function bit [31:0] immediate(rvc_row row, bit [15:0] c);
      bit [31:0] value;
      value = row.imm_fixed;
      for (int i = 0; i < 16; i++) begin
        if (row.imm_of_bit[i] >= 0) value[row.imm_of_bit[i]] = c[i];
      end
      if (row.imm_signed && value[row.imm_top]) begin
        for (int b = row.imm_top + 1; b < 32; b++) value[b] = 1'b1;
      end
      return value;
    endfunction

    static function bit holds(string conditions, bit [15:0] c, bit [31:0] imm);
      string words[$];
      split_words(conditions, words);
      foreach (words[w]) begin
        case (words[w])
          "imm!=0": if (imm == 0) return 0;
          "rd!=0": if (c[11:7] == 0) return 0;
          "rd!=2": if (c[11:7] == 2) return 0;
          "rs2!=0": if (c[6:2] == 0) return 0;
          default: $fatal(1, "rvc model: unknown condition %s", words[w]);
        endcase
      end
      return 1;
    endfunction

    // Lay out the fields of a base format, most significant first
    static function bit [31:0] assemble(rvc_row row, bit [15:0] c, bit [31:0] imm);
      string words[$];
      bit [31:0] word;
      int position;
      split_words(row.layout, words);
      word = 0;
      position = 32;
      foreach (words[w]) begin
        if (words[w].substr(0, 3) == "imm[") begin
          int bits[$];
          bit_list(words[w].substr(4, words[w].len() - 2), bits);
          foreach (bits[k]) begin
            position--;
            word[position] = imm[bits[k]];
          end
        end else begin
          bit [31:0] value;
          int width;
          case (words[w])
            "funct7": begin value = 32'(row.funct7); width = 7; end
            "rs2": begin value = 32'(register(row.rs2_source, c)); width = 5; end
            "rs1": begin value = 32'(register(row.rs1_source, c)); width = 5; end
            "funct3": begin value = 32'(row.funct3); width = 3; end
            "rd": begin value = 32'(register(row.rd_source, c)); width = 5; end
            "opcode": begin value = 32'(row.opcode); width = 7; end
            default: $fatal(1, "rvc model: unknown field %s", words[w]);
          endcase
          for (int b = width - 1; b >= 0; b--) begin
            position--;
            word[position] = value[b];
          end
        end
      end
      if (position != 0) $fatal(1, "rvc model: layout %s is %0d bits short", row.layout, position);
      return word;
    endfunction

    // Expand one parcel; a reserved one returns zero-extended with legal = 0
    function bit [31:0] expand(bit [15:0] c, output bit legal, output string name);
      foreach (rows[r]) begin
        if ((c & rows[r].mask) == rows[r].match) begin
          bit [31:0] imm;
          imm = immediate(rows[r], c);
          if (holds(rows[r].conditions, c, imm)) begin
            legal = 1;
            name = rows[r].name;
            return assemble(rows[r], c, imm);
          end
        end
      end
      legal = 0;
      name = "reserved";
      return {16'h0000, c};
    endfunction
  endclass

endpackage
