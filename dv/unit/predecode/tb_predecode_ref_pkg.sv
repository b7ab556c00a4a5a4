// Predecode reference model

package tb_predecode_ref_pkg;
  import mnu_pkg::*;
  import tb_predecode_rvc_pkg::*;

  typedef struct {
    int take;
    bit redirect;
    int redirect_lane;
    end_type_e redirect_type;
    bit [VaW-1:0] redirect_target;
    bit [LenW-1:0] redirect_length;
    bit [InstW-1:0] instr[Lanes];
    bit compressed[Lanes];
    bit pred_taken[Lanes];
  } ref_result_t;

  typedef enum {
    KIND_PLAIN,
    KIND_COND,
    KIND_JAL,
    KIND_JALR
  } kind_e;

  class predecode_ref;
    rvc_model rvc;

    function new(rvc_model model);
      rvc = model;
    endfunction

    // Decode the word as the back end would see it
    function void decode(bit [31:0] raw, output bit [31:0] word, output bit short_form);
      bit legal;
      string name;
      short_form = raw[1:0] != 2'b11;
      if (short_form) word = rvc.expand(raw[15:0], legal, name);
      else word = raw;
    endfunction

    static function kind_e kind_of(bit [31:0] word);
      case (word[6:0])
        7'b1100011: return (word[14:12] inside {3'd2, 3'd3}) ? KIND_PLAIN : KIND_COND;
        7'b1101111: return KIND_JAL;
        7'b1100111: return (word[14:12] == 3'd0) ? KIND_JALR : KIND_PLAIN;
        default: return KIND_PLAIN;
      endcase
    endfunction

    // Type of a transfer by its link registers
    static function end_type_e type_of(bit [31:0] word);
      bit rd_link;
      bit rs1_link;
      rd_link = word[11:7] inside {5'd1, 5'd5};
      rs1_link = word[19:15] inside {5'd1, 5'd5};
      case (kind_of(word))
        KIND_COND: return END_COND;
        KIND_JAL: return rd_link ? END_CALL : END_JUMP;
        KIND_JALR: return rd_link ? END_ICALL : (rs1_link ? END_RET : END_IJUMP);
        default: return END_FALL;
      endcase
    endfunction

    static function bit [VaW-1:0] target_of(bit [31:0] word, bit [VaW-1:0] pc);
      longint offset;
      if (kind_of(word) == KIND_JAL) begin
        offset = longint'({word[31], word[19:12], word[20], word[30:21], 1'b0});
        offset = (offset << 43) >>> 43;
      end else begin
        offset = longint'({word[31], word[7], word[30:25], word[11:8], 1'b0});
        offset = (offset << 51) >>> 51;
      end
      return pc + VaW'(offset);
    endfunction

    static function bit taken_type(end_type_e t);
      return t inside {END_COND, END_JUMP, END_CALL, END_IJUMP, END_ICALL, END_RET};
    endfunction

    // Work through the group lane by lane
    function ref_result_t run(align_group_t group);
      ref_result_t r;
      r.take = 0;
      r.redirect = 0;
      r.redirect_lane = -1;
      r.redirect_type = END_FALL;
      r.redirect_target = 0;
      r.redirect_length = 0;
      for (int lane = 0; lane < Lanes; lane++) begin
        align_inst_t in;
        bit [31:0] word;
        bit short_form;
        kind_e kind;
        end_type_e actual;
        end_type_e want_type;
        bit [VaW-1:0] want_target;
        bit [VaW-1:0] fall;
        bit [VaW-1:0] direct;
        bit redirect;

        in = group.inst[lane];
        decode(in.raw, word, short_form);
        r.instr[lane] = word;
        r.compressed[lane] = short_form;
        r.pred_taken[lane] = in.length_known && in.entry_last && taken_type(in.pred_end_type);
        if (!group.valid || !in.valid) break;

        // Fault: one slot, then stop
        if (in.fault != FAULT_NONE) begin
          r.take = lane + 1;
          break;
        end

        // An instruction that would end past parcel 128 starts the next entry
        if (int'(in.offset) + (short_form ? 1 : 2) > MaxStreamParcels) begin
          r.redirect = 1;
          r.redirect_lane = lane;
          r.redirect_type = END_FALL;
          r.redirect_target = in.pc;
          r.redirect_length = in.offset;
          break;
        end

        kind = kind_of(word);
        actual = type_of(word);
        fall = in.pc + (short_form ? 2 : 4);
        direct = target_of(word, in.pc);

        // Unknown length: stop in front of the first transfer
        if (!in.length_known) begin
          if (kind != KIND_PLAIN) break;
          r.take = lane + 1;
          continue;
        end

        redirect = 0;
        want_type = END_FALL;
        want_target = fall;
        if (!in.entry_last) begin
          if (kind == KIND_JAL) begin
            redirect = 1;
            want_type = actual;
            want_target = direct;
          end
        end else begin
          case (in.pred_end_type)
            END_TRAP: ;
            END_FALL: begin
              if (kind == KIND_JAL) begin
                redirect = 1;
                want_type = actual;
                want_target = direct;
              end else if (in.pred_target != fall) begin
                redirect = 1;
              end
            end
            END_COND: begin
              case (kind)
                KIND_COND: begin
                  if (direct != in.pred_target) begin
                    redirect = 1;
                    want_type = END_COND;
                    want_target = direct;
                  end
                end
                KIND_JAL: begin
                  redirect = 1;
                  want_type = actual;
                  want_target = direct;
                end
                KIND_JALR: begin
                  redirect = 1;
                  want_type = actual;
                  want_target = in.pred_target;
                end
                default: redirect = 1;
              endcase
            end
            END_JUMP, END_CALL: begin
              case (kind)
                KIND_JAL: begin
                  if (actual != in.pred_end_type || direct != in.pred_target) begin
                    redirect = 1;
                    want_type = actual;
                    want_target = direct;
                  end
                end
                KIND_JALR: begin
                  redirect = 1;
                  want_type = actual;
                  want_target = in.pred_target;
                end
                default: redirect = 1;
              endcase
            end
            default: begin
              case (kind)
                KIND_JAL: begin
                  redirect = 1;
                  want_type = actual;
                  want_target = direct;
                end
                KIND_JALR: begin
                  if (actual != in.pred_end_type) begin
                    redirect = 1;
                    want_type = actual;
                    want_target = in.pred_target;
                  end
                end
                default: redirect = 1;
              endcase
            end
          endcase

          // The aligner can ask for a redirect that repeats the predicted end
          if (in.self_redirect && !redirect && in.pred_end_type != END_TRAP) begin
            redirect = 1;
            if (kind == KIND_JAL) begin
              want_type = actual;
              want_target = direct;
            end else if (kind == KIND_COND && in.pred_end_type == END_COND) begin
              want_type = END_COND;
              want_target = direct;
            end else if (kind == KIND_JALR && taken_type(in.pred_end_type)) begin
              want_type = actual;
              want_target = in.pred_target;
            end
          end
        end

        r.take = lane + 1;
        if (redirect) begin
          r.redirect = 1;
          r.redirect_lane = lane;
          r.redirect_type = want_type;
          r.redirect_target = want_target;
          r.redirect_length = in.offset + (short_form ? 1 : 2);
          r.pred_taken[lane] = want_type != END_FALL;
          break;
        end
      end
      return r;
    endfunction
  endclass

endpackage
