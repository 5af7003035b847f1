#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."

count=${1:-30}
name=${2:-linhares-psd-mutants}
table=dv/mutants/table.tsv
units=(${DRAW_UNITS:-front ring sched fft of cstore out})

seed() { yes "$1"; }

fault() {
  python3 - "$@" <<'EOF'
import pathlib
import re
import sys

DECL = re.compile(r"^\s*(logic|wire|reg|input|output|inout|localparam|parameter|typedef|import|module|"
                  r"function|task|int|genvar|for|end(?! else)|begin|always|unique|case|endcase|`|\.|\w+_t\s+\w+)\b")
CHECK = re.compile(r"\$\w+|assert|assume|cover|property|\bunused")
CONTROL = {"state", "st", "valid", "ready", "en", "enable", "count", "cnt", "busy", "done", "start", "last",
           "fire", "hold", "req", "ack", "grant", "lock", "pend", "pending", "full", "empty", "stall", "idle",
           "abort", "retry", "wait", "ptr", "head", "tail", "phase", "sel", "go", "armed", "run", "flush",
           "refuse", "admit", "active", "issue", "push", "pop", "we", "load", "clear", "free", "used", "next",
           "first", "release", "late", "held", "overrun", "stamped", "accept", "stop", "gnt", "resolve", "err", "error", "wr", "rd",
           "write", "read", "kill", "hit", "match", "mode"}
SIMPLE = r"[\w.']+(?:\[[^\]]*\])?"
OPS = ["eq-ne", "lt-le", "and-or", "xor-or", "shift", "add-sub", "swap-sub", "drop-term", "const", "invert", "stick"]


def split(text):
    code = text.split("//")[0].rstrip()
    match = re.match(r"^(\s*(?:assign\s+|return\s+)?(?:[^=<>!;?]+?\s(?:<=|=)\s)?)(.*)$", code)
    if re.match(r"^\s*(end else )?(if|else if) \(", code) or not match:
        return "", code
    return match.group(1), match.group(2)


def is_logic(text):
    code = text.split("//")[0].strip()
    if not code or DECL.match(code) or CHECK.search(code) or "rst_n" in code:
        return False
    if re.match(r"^(end else )?(if|else if) \(", code):
        return True
    if code.startswith("return ") and code.endswith(";"):
        return True
    return code.endswith(";") and bool(re.search(r"\s(<=|=)\s", code))


def kind(text):
    words = {part for word in re.findall(r"[A-Za-z_]\w*", text.split("//")[0]) for part in word.lower().split("_")}
    flag = re.search(r"\s(<=|=) 1'b[01];", text)
    steer = re.match(r"^\s*(end else )?(if|else if) \(", text)
    counter = re.match(r"^\s*([\w.\[\]]+) <?= \1 [+-] (\d+'[bdh])?1;", text)
    return "control" if steer or flag or counter or words & CONTROL else "datapath"


def bump(match):
    lit = match.group(0)
    if lit in ("'0", "'1"):
        return "'1" if lit == "'0" else "'0"
    sized = re.match(r"(\d+)'([bdh])(\w+)", lit)
    if sized:
        width, base, digits = sized.groups()
        radix = {"b": 2, "d": 10, "h": 16}[base]
        value = (int(digits.replace("_", ""), radix) + 1) % (radix ** len(digits.replace("_", "")) if base == "b" else 1 << 64)
        if base == "b" and width == "1":
            return "1'b" + ("0" if digits == "1" else "1")
        return f"{width}'{base}" + (format(value, "x") if base == "h" else format(value, "b") if base == "b" else str(value))
    return str(int(lit) + 1)


def mutate(op, text):
    head, expr = split(text)
    comment = text[len(text.split("//")[0]):]
    rules = {
        "eq-ne": [(r" (==|!=) ", lambda m: " != " if m.group(1) == "==" else " == ")],
        "lt-le": [(r" (<=|<|>=|>) ", lambda m: {" < ": " <= ", " <= ": " < ", " > ": " >= ", " >= ": " > "}[m.group(0)])],
        "and-or": [(r" (&&|\|\|) ", lambda m: " || " if m.group(1) == "&&" else " && "),
                   (r" (&|\|) ", lambda m: " | " if m.group(1) == "&" else " & ")],
        "xor-or": [(r" \^ ", lambda m: " | ")],
        "shift": [(r" (<<|>>) ", lambda m: " >> " if m.group(1) == "<<" else " << ")],
        "add-sub": [(r" (\+|-) ", lambda m: " - " if m.group(1) == "+" else " + ")],
        "swap-sub": [(rf"({SIMPLE}) - ({SIMPLE})(?![\w\[])", lambda m: f"{m.group(2)} - {m.group(1)}")],
        "drop-term": [(rf" \+ {SIMPLE}(?![\w\[(])", lambda m: "")],
        "const": [(r"(?<![\w'\[:])(\d+'[bdh][0-9a-fA-F_]+|'[01]|\d+)(?![\w'\]:])", bump)],
        "invert": [(r"^(\s*(?:end else )?(?:else )?if )\((.*)\)( begin)?$", lambda m: f"{m.group(1)}(!({m.group(2)})){m.group(3) or ''}"),
                   (r"^(\w+(?:\[\w+\])?) \? ", lambda m: f"!{m.group(1)} ? ")],
        "stick": [(r"^(?!'[01];|\d+'[bdh]0+;)(.*);$", lambda m: "'0;")],
    }
    target = expr.strip() if head else expr
    for pattern, replace in rules[op]:
        new, hits = re.subn(pattern, replace, target, count=1)
        if hits and new != target:
            new_code = head + new if head else new
            if op == "stick" and not head:
                continue
            return (new_code + comment).strip()
    return None


mode = sys.argv[1]
if mode == "cands":
    root = pathlib.Path(".")
    for unit in sys.argv[2:]:
        for path in sorted((root / "rtl" / unit).rglob("*.sv")):
            in_reset = None
            for number, line in enumerate(path.read_text().splitlines(), 1):
                indent = len(line) - len(line.lstrip())
                if re.match(r"\s*if \(!rst_n", line):
                    in_reset = indent
                    continue
                if in_reset is not None:
                    if indent == in_reset and line.strip().startswith("end"):
                        in_reset = None
                    continue
                if is_logic(line) and any(mutate(op, line) for op in OPS[:-1]):
                    print(f"{unit}\t{path}\t{number}\t{kind(line)}\t{line.strip()}")
elif mode == "ops":
    print("\n".join(op for op in OPS if mutate(op, sys.argv[2])))
else:
    print(mutate(mode, sys.argv[2]))
EOF
}

if [ -e "$table" ] && [ $# -lt 2 ]; then
  echo "draw.sh: $table exists, so a further draw needs its own NAME" >&2
  exit 1
fi

# CANDIDATE LINES
pool=$(mktemp)
trap 'rm -f "$pool"' EXIT
fault cands "${units[@]}" > "$pool"

# SHARES PER UNIT
# Shares follow each unit's count of logic lines by largest remainder. An odd share gives its
# extra line to control and datapath in turn, so the draw stays half control.
shares=$(awk -F'\t' -v n="$count" -v order="${units[*]}" '
  { lines[$1]++; total++ }
  END {
    split(order, unit, " ")
    for (i in unit) { exact = n * lines[unit[i]] / total; share[unit[i]] = int(exact); left[unit[i]] = exact - int(exact); given += int(exact) }
    while (given < n) { best = ""; for (i in unit) if (best == "" || left[unit[i]] > left[best]) best = unit[i]; share[best]++; left[best] = -1; given++ }
    extra = 0
    for (i = 1; i <= length(unit); i++) {
      u = unit[i]; c = int(share[u] / 2); d = c
      if (share[u] % 2) { if (extra % 2 == 0) c++; else d++; extra++ }
      print u, c, d
    }
  }' "$pool")

# DRAW
if [ -e "$table" ]; then
  id=$(tail -n +2 "$table" | wc -l)
else
  id=0
  printf 'id\tunit\tfile\tline\told\tnew\toperator\tkind\ttest\toutcome\tnote\n' > "$table"
fi
while read -r unit control datapath; do
  for part in control datapath; do
    want=${!part}
    [ "$want" -gt 0 ] || continue
    awk -F'\t' -v u="$unit" -v k="$part" '$1 == u && $4 == k' "$pool" \
      | shuf -n "$want" --random-source=<(seed "$name-$unit-$part") \
      | while IFS=$'\t' read -r unit file line kind old; do
          id=$((id + 1))
          mid=$(printf 'm%02d' "$id")
          op=$(fault ops "$old" | shuf -n 1 --random-source=<(seed "$name-$mid"))
          new=$(fault "$op" "$old")
          test=unit-$unit
          [[ $file == rtl/cstore/bch/* ]] && test=unit-bch
          printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t\t\n' "$mid" "$unit" "$file" "$line" "$old" "$new" "$op" "$kind" "$test" >> "$table"
        done
    id=$(tail -n +2 "$table" | wc -l)
  done
done <<< "$shares"

column -t -s $'\t' "$table" | cut -c1-200
