#!/usr/bin/env python3
"""Write the deliberately broken model variants and say which must fail.

Each variant is a copy of kn_miss.m, kn_bank.m or kn_ocache_bank.m with one
rule of the specification or one forwarding path of the bank changed. make model-variants runs every copy and expects each to
end in a counterexample. These are test bugs, never part of the models.
"""
import sys
from pathlib import Path

VARIANTS = {
    "miss_step_freed_early": (
        "kn_miss.m",
        "a step ends after an error on one half, its other read still out",
        [
            ('  rule "step ends, owner finishes"\n    owner_settled(o)\n',
             '  rule "step ends, owner finishes"\n    owner_settled(o)'
             ' | (owner[o].busy & exists s: slot_t do owner_of(s) = o'
             ' & slot[s].state = SLOT_DONE & slot[s].failed end)\n'),
            ("      if owner_of(s) = o & slot[s].state = SLOT_DONE then\n"
             "        release_slot(s);\n      end;\n    end;\n    free_owner(o);",
             "      if owner_of(s) = o then\n"
             "        release_slot(s);\n      end;\n    end;\n    free_owner(o);"),
        ],
    ),
    "miss_direct_fills": (
        "kn_miss.m",
        "a direct read fills way 0",
        [
            ("    respond(d.slot, d.line, r_error, d.generation, false);\n",
             "    respond(d.slot, d.line, r_error, d.generation, false);\n"
             "    if !r_error & !cached(d.line) then\n"
             "      way_valid[0] := true;\n      way_tag[0] := d.line;\n    end;\n"),
        ],
    ),
    "miss_merge_during_answers": (
        "kn_miss.m",
        "the MSHR takes merges until its fill has answered the last target",
        [
            ("  mshr[fill_mshr].state := MSHR_FREE;\n"
             "  undefine mshr[fill_mshr].line;\n"
             "  undefine mshr[fill_mshr].head;\n"
             "  undefine fill_mshr;\n", ""),
            ("  if last then\n    fill_valid := false;\n",
             "  if last then\n    mshr[fill_mshr].state := MSHR_FREE;\n"
             "    undefine mshr[fill_mshr].line;\n"
             "    undefine mshr[fill_mshr].head;\n"
             "    undefine fill_mshr;\n    fill_valid := false;\n"),
            ("    mshr[m].state = MSHR_FREE | !cached(mshr[m].line)\n",
             "    mshr[m].state = MSHR_FREE | mshr[m].state = MSHR_FILL"
             " | !cached(mshr[m].line)\n"),
        ],
    ),
    "bank_switch_no_stall": (
        "kn_bank.m",
        "the lane switch has no stall for two answers on one lane",
        [
            ("      if bank_lane = other_lane then\n",
             "      if bank_lane = other_lane then\n"
             '        error "two answers for one lane in one cycle";\n'),
        ],
    ),
    "bank_no_partial_bypass": (
        "kn_bank.m",
        "the partial buffer read does not see the write of the same cycle",
        [
            ("        if written[l] & written_context[l] = c then\n",
             "        if false then\n"),
        ],
    ),
    "bank_tag_read_early": (
        "kn_bank.m",
        "the tag file is read a cycle before the tag stage, with no forwarding",
        [
            ("  tag_op_rec: record\n    kind: op_kind_t;\n",
             "  tag_op_rec: record\n"
             "    seen_valid: array [way_t] of boolean;\n"
             "    seen_tag: array [way_t] of line_t;\n"
             "    kind: op_kind_t;\n"),
            ("          if !hit & way_valid[w] & way_tag[w] = tag_op.line then\n",
             "          if !hit & tag_op.seen_valid[w]"
             " & tag_op.seen_tag[w] = tag_op.line then\n"),
            ("    m: mshr_t;\n",
             "    m: mshr_t;\n"
             "    early_valid: array [way_t] of boolean;\n"
             "    early_tag: array [way_t] of line_t;\n"),
            ("    fill_at_start := fill.state;\n",
             "    fill_at_start := fill.state;\n"
             "    early_valid := way_valid;\n"
             "    early_tag := way_tag;\n"),
            ("          next_tag_op.kind := OP_LOOKUP;\n",
             "          next_tag_op.kind := OP_LOOKUP;\n"
             "          next_tag_op.seen_valid := early_valid;\n"
             "          next_tag_op.seen_tag := early_tag;\n"),
        ],
    ),
    "bank_mshr_freed_on_return": (
        "kn_bank.m",
        "the MSHR is freed when its line returns, before the tag write",
        [
            ("    mshr[m].state := MSHR_QUEUED;\n"
             "    fill.state := FILL_NEW;\n"
             "    fill.mshr := m;\n"
             "    fill.line := mshr[m].line;\n",
             "    fill.state := FILL_NEW;\n"
             "    fill.mshr := m;\n"
             "    fill.line := mshr[m].line;\n"
             "    fill.cursor := mshr[m].head;\n"
             "    mshr[m].state := MSHR_FREE;\n"
             "    undefine mshr[m].line;\n"
             "    undefine mshr[m].head;\n"),
            ("        m := fill.mshr;\n        r := mshr[m].head;\n",
             "        m := fill.mshr;\n        r := fill.cursor;\n"),
            ("        mshr[m].state := MSHR_FREE;\n"
             "        undefine mshr[m].line;\n"
             "        undefine mshr[m].head;\n"
             "        undefine req[r].next;\n"
             "      case OP_FILL_NEXT:\n",
             "        undefine req[r].next;\n"
             "      case OP_FILL_NEXT:\n"),
        ],
    ),
    "bank_data_written_on_entry": (
        "kn_bank.m",
        "a fill writes its data when it enters the bank, ahead of older hits",
        [
            ("  tag_op_rec: record\n    kind: op_kind_t;\n",
             "  tag_op_rec: record\n    way: way_t;\n    kind: op_kind_t;\n"),
            ("        way_valid[victim] := true;\n"
             "        way_tag[victim] := tag_op.line;\n",
             "        way_valid[tag_op.way] := true;\n"
             "        way_tag[tag_op.way] := tag_op.line;\n"),
            ("        next_data_op.way := victim;\n",
             "        next_data_op.way := tag_op.way;\n"),
            ("        next_tag_op.kind := OP_FILL_FIRST;\n"
             "        next_tag_op.line := fill.line;\n",
             "        next_tag_op.kind := OP_FILL_FIRST;\n"
             "        next_tag_op.line := fill.line;\n"
             "        next_tag_op.way := victim;\n"
             "        way_data[victim] := fill.line;\n"),
        ],
    ),
    "ocache_no_row_forward": (
        "kn_ocache_bank.m",
        "the compare stage ignores the tag row that the fill one slot ahead wrote",
        [
            ("    if p2.fill & p2.good then\n      row := p2.row;\n",
             "    if false then\n      row := p2.row;\n"),
        ],
    ),
    "ocache_no_write_forward": (
        "kn_ocache_bank.m",
        "a hit reads the array while a write of its way is still queued",
        [
            ("          if k < write_count & write_queue[k].way = p2.way then\n",
             "          if false then\n"),
        ],
    ),
    "ocache_no_hit_credit": (
        "kn_ocache_bank.m",
        "a lookup enters without a hit-queue credit, with one entry per hit queue",
        [
            ("  HIT_DEPTH: 2;\n", "  HIT_DEPTH: 1;\n"),
            ("  return reserved[0] < HIT_DEPTH & reserved[1] < HIT_DEPTH\n    & req_count",
             "  return req_count"),
        ],
    ),
    "ocache_no_request_credit": (
        "kn_ocache_bank.m",
        "a lookup enters without a request-queue credit, with m_mem_ready free to fall",
        [
            ("  MEM_STALLS: 0;\n", "  MEM_STALLS: 1;\n"),
            ("    & req_count + (p1.lookup ? 1 : 0) + (p2.lookup ? 1 : 0) < REQ_DEPTH;\n",
             ";\n"),
        ],
    ),
}


def main():
    if len(sys.argv) != 3 or sys.argv[1] not in ("list", "write"):
        sys.exit("usage: variants.py list|write OUTPUT_DIR")
    source = Path(__file__).resolve().parent
    out = Path(sys.argv[2])
    out.mkdir(parents=True, exist_ok=True)
    for name, (model, what, edits) in VARIANTS.items():
        if sys.argv[1] == "list":
            print(f"{name}: {what}")
            continue
        text = (source / model).read_text()
        for old, new in edits:
            if text.count(old) != 1:
                sys.exit(f"variant {name}: the text to change is not in {model} exactly once")
            text = text.replace(old, new)
        (out / f"{name}.m").write_text(f"-- Deliberately broken copy of {model}: {what}\n" + text)


if __name__ == "__main__":
    main()
