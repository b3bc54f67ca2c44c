#!/usr/bin/env python3
# Plant the mutant rows of one harness behind a run-time selection
# Usage: schema.py COPY HARNESS < rows of mutants.tsv
import re
import sys
from pathlib import Path

GUARD = "gq_mutant_pkg::active == {number}"
LVALUE = r"[A-Za-z_]\w*(?:\[[^\];]*\]|\.[A-Za-z_]\w*)*"
LABEL = r"(?:default|[A-Za-z_]\w*(?:\s*,\s*[A-Za-z_]\w*)*)\s*:(?!:)\s*"
KEYWORDS = {"begin", "end", "fork", "join", "case", "endcase", "for", "foreach", "while", "repeat",
            "assign", "return", "else", "generate", "endgenerate"}


# Check that brackets close in order
def balanced(text):
    depth = 0
    for char in text:
        depth += char in "([{"
        depth -= char in ")]}"
        if depth < 0:
            return False
    return depth == 0


# List the identifiers and keywords of a text
def words(text):
    return set(re.findall(r"[A-Za-z_]\w*", text))


# Match one whole assignment, also under an if without else
def assignment(text):
    match = re.fullmatch(rf"(?:if\s*\((?P<cond>.*)\)\s*)?(?P<lhs>{LVALUE})\s*(?:<=|=)\s*(?P<rhs>[^;]*);", text)
    if not match or words(text) & KEYWORDS:
        return None
    if match["cond"] is not None and not balanced(match["cond"]):
        return None
    return match if balanced(match["rhs"]) else None


# Name the shape that the old and new lines share, with the parts the guard keeps
def shape(old, new, next_line):
    # Continuous assignment with its whole right-hand side on the line
    pattern = rf"(\s*assign\s+({LVALUE})\s*=\s*)([^;]*);"
    old_match, new_match = re.fullmatch(pattern, old), re.fullmatch(pattern, new)
    if old_match and new_match:
        if old_match[1] != new_match[1]:
            return None, "the assignment target differs"
        if not (balanced(old_match[3]) and balanced(new_match[3])):
            return None, "the right-hand side is not whole on the line"
        return ("assign", old_match[1], old_match[2], old_match[3], new_match[3]), None

    # Condition of an if that opens its branch
    pattern = r"(\s*(?:end\s+)?(?:else\s+)?(?:unique\s+|priority\s+)?if\s*)\((.*)\)(\s*(?:begin(?:\s*:\s*\w+)?)?)"
    old_match, new_match = re.fullmatch(pattern, old), re.fullmatch(pattern, new)
    if old_match and new_match and balanced(old_match[2]) and balanced(new_match[2]):
        if old_match.group(1, 3) != new_match.group(1, 3):
            return None, "the text around the condition differs"
        return ("if", old_match[1], old_match[3], old_match[2], new_match[2]), None

    # Whole procedural statement, optionally behind a case label
    pattern = rf"(\s*)({LABEL})?(.*;)"
    old_match, new_match = re.fullmatch(pattern, old), re.fullmatch(pattern, new)
    if old_match and new_match and assignment(old_match[3]) and assignment(new_match[3]):
        if old_match.group(1, 2) != new_match.group(1, 2):
            return None, "the indent or case label differs"
        if assignment(old_match[3])["cond"] is not None and re.match(r"\s*else\b", next_line):
            return None, "an else follows the if on the next line"
        return ("statement", old_match[1], old_match[2] or "", old_match[3], new_match[3]), None

    return None, "the line is not a whole assignment, if condition or continuous assignment"


# Form the guarded line of one row
def guarded(form, number):
    kind, first, second, old, new = form
    guard = GUARD.format(number=number)
    if kind == "assign":
        # Cast both sides to the target type, so each is sized as in its own assignment
        cast = f"type({second})'"
        return f"{first}({guard}) ? {cast}({new}) : {cast}({old});"
    if kind == "if":
        other = guard.replace("==", "!=")
        return f"{first}((({guard}) && ({new})) || (({other}) && ({old}))){second}"
    return f"{first}{second}if ({guard}) begin {new} end else begin {old} end"


# Read a guarded line back as the plain line it is with its row selected or not
def reduce(line, number, selected):
    guard = re.escape(GUARD.format(number=number))
    other = guard.replace("==", "!=")
    match = re.fullmatch(rf"(\s*assign\s+({LVALUE})\s*=\s*)\({guard}\) \? type\(\2\)'\((.*)\) : type\(\2\)'\((.*)\);", line)
    if match:
        return f"{match[1]}{match[3] if selected else match[4]};"
    match = re.fullmatch(rf"(.*?if\s*)\(\(\({guard}\) && \((.*)\)\) \|\| \(\({other}\) && \((.*)\)\)\)(.*)", line)
    if match:
        return f"{match[1]}({match[2] if selected else match[3]}){match[4]}"
    match = re.fullmatch(rf"(.*?)if \({guard}\) begin (.*) end else begin (.*) end", line)
    if match:
        return f"{match[1]}{match[2] if selected else match[3]}"
    return None


# Find the row's line, also after it moved
def locate(lines, number, old):
    if 0 < number <= len(lines) and lines[number - 1] == old:
        return number
    # Follow it only while its text is unique
    found = [index + 1 for index, text in enumerate(lines) if text == old]
    return found[0] if len(found) == 1 else None


def main():
    copy, harness = Path(sys.argv[1]), sys.argv[2]
    rows = [line.rstrip("\n").split("\t") for line in sys.stdin if line.startswith("M")]
    files = {}
    taken = set()
    planted = {}
    schema = []
    for row_id, _unit, name, line, _kind, old, new, _test in rows:
        number = int(row_id[1:])
        lines = files.setdefault(name, (copy / name).read_text().split("\n"))
        index = locate(lines, int(line), old)
        if index is None:
            print(f"{row_id} copy {name}:{line} no longer holds its text")
            continue
        if (name, index) in taken:
            print(f"{row_id} copy {name}:{index} holds another row of this schema")
            continue
        next_line = next((text for text in lines[index:] if text.strip()), "")
        form, reason = shape(old, new, next_line)
        if form is None:
            print(f"{row_id} copy {name}:{index} {reason}")
            continue
        text = guarded(form, number)
        if reduce(text, number, True) != new or reduce(text, number, False) != old:
            print(f"{row_id} copy {name}:{index} the guarded line does not read back as the row")
            continue
        lines[index - 1] = text
        taken.add((name, index))
        planted.setdefault(name, []).append(row_id)
        schema.append(number)
        print(f"{row_id} schema {name}:{index}")
        print(f"    row     {new.strip()}")
        print(f"    schema  {text.strip()}")

    # Write the planted files, marked at their end to keep the line numbers, and the selection
    for name, ids in planted.items():
        lines = files[name]
        note = f"// Rows {', '.join(ids)} planted by dv/mutants/schema.py, generated, do not edit"
        lines.insert(len(lines) - (lines[-1] == ""), note)
        (copy / name).write_text("\n".join(lines))
    cases = "\n".join(f"      {number}: $display(\"mutant: M%02d selected\", active);" for number in schema)
    (copy / "dv/mutants/gq_mutant_pkg.sv").write_text(f"""\
// Mutant selection of the {harness} schema
// Generated by dv/mutants/schema.py from dv/mutants/mutants.tsv, do not edit

package gq_mutant_pkg;
  int unsigned active = 0;
endpackage

module gq_mutant_select;
  import gq_mutant_pkg::*;

  // Take the row from +MUTANT=Mnn and stop on a row that this schema does not hold
  initial begin
    void'($value$plusargs("MUTANT=M%d", active));
    case (active)
      0: $display("mutant: none selected");
{cases}
      default: $fatal(1, "mutant: M%02d is not in this schema", active);
    endcase
  end
endmodule

bind {harness} gq_mutant_select u_mutant_select ();
""")


if __name__ == "__main__":
    main()
