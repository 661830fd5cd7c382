#!/usr/bin/env bash
# Lists the RTL lines of a block that a planted fault may go on, one "file:line tag" a
# line (tag control or datapath); a block's mutant table draws its lines from this
# list with shuf, by the command in its header. The argument is the block's synthesis
# file list; without one, volley_sync's units in the order of its table's draw.
set -euo pipefail
cd "$(dirname "$0")/../.."
if [ $# -eq 0 ]; then
    files=(rtl/vs_*.sv rtl/volley_sync.sv)
else
    mapfile -t files < <(grep -v '^\s*\(//\|-f\|$\)' "$1")
fi
python3 - "${files[@]}" <<'PY'
# Candidates: the lines between a module's (or the package's) header and its
# assertion section that hold an assignment, a condition (if, case, case label,
# for), a function's return value, an instance's port connection, a localparam with
# a computed value or a row of the slot table, and the continuation lines of these.
# Not candidates: comments, blank lines, begin/end, typedef bodies, declarations
# without a value, parameter overrides, rows of plain numbers.
# Tag: control for a condition line, or when the left-hand side (signal, struct
# field, localparam, connected signal, function result) is one bit wide, of an enum
# type or a struct of such fields only (a command); datapath for every other one.
import re, sys
DECL = re.compile(r'^\s*(?:localparam\s+|input\s+|output\s+)?(logic|int unsigned|int'
                  r'|longint unsigned|longint|\w+_[et])\b\s*(signed\s*)?((?:\[[^\]]*\]\s*)*)(\w+)')
COND = re.compile(r'^(end\s+)?(else\s+)?(if|case|for)\s*\(|^[\w, ]+:\s*\S')
LHS = re.compile(r'^(?:assign\s+)?([A-Za-z_]\w*)((?:\.\w+|\[[^\]]*\])*)\s*(<=|=)(?!=)')
STRUCT = re.compile(r'typedef\s+struct\s+packed\s*\{(.*?)\}\s*(\w+)\s*;', re.S)
SKIP = re.compile(r'^(begin|end\b|else$|endcase|endfunction|always_|function\b|default: begin'
                  r'|\)|\}|\w+\s+u_\w+\s*\($|[\w\s\[\]:*-]*\w+\s*;$)')

CONTROL_STRUCTS = set()  # structs of one-bit and enum fields only (commands)

def one_bit(kind, ranges):
    if kind in CONTROL_STRUCTS:
        return True
    return kind.endswith('_e') or (kind == 'logic' and not ranges.strip())

def declarations(text):
    types, fields = {}, {}
    text = re.sub(r'//[^\n]*', '', text)
    for body, name in STRUCT.findall(text):
        fields[name] = {}
        for decl in body.split(';'):
            m = DECL.match(decl.strip())
            if m:
                fields[name][m.group(4)] = one_bit(m.group(1), m.group(3))
        if fields[name] and all(fields[name].values()):
            CONTROL_STRUCTS.add(name)
    alias = dict(re.findall(r'parameter\s+type\s+(\w+)\s*=\s*(\w+)', text))
    for line in text.split('\n'):
        line = line.split('//')[0]
        for name, target in alias.items():
            line = re.sub(r'\b%s\b' % name, target, line)
        m = DECL.match(line)
        if m:
            types.setdefault(m.group(4), (m.group(1), one_bit(m.group(1), m.group(3))))
    return types, fields

pkg_types, pkg_fields = {}, {}
for path in sys.argv[1:]:
    if path.endswith('_pkg.sv'):
        types, fields = declarations(open(path).read())
        pkg_types.update(types)
        pkg_fields.update(fields)
for path in sys.argv[1:]:
    text = open(path).read()
    lines = text.split('\n')
    types, fields = declarations(text)
    types, fields = {**pkg_types, **types}, {**pkg_fields, **fields}
    start = next(i for i, l in enumerate(lines) if l.startswith((');', 'package'))) + 1
    end = next((i for i, l in enumerate(lines) if l.strip() == '// ---- assertions'), len(lines))
    cont, table, in_typedef, in_override = None, False, False, False
    for i in range(start, end):
        code = lines[i].split('//')[0].strip()
        if not code:
            continue
        tag = None
        if cont:  # continuation of an open statement; table rows only if aggregates
            tag = cont if (not table or code.startswith("'{")) and re.search(r'\w', code) else None
            if code.endswith(';'):
                cont, table = None, False
        elif in_typedef or (code.startswith('typedef') and not code.endswith(';')):
            in_typedef = not code.startswith('}')
        elif in_override or re.match(r'^\w+\s+#\($', code):
            in_override = not code.startswith(')')
        elif code.startswith('localparam'):
            m = DECL.match(code)
            value = code.split('=', 1)[1] if '=' in code else ''
            if m and re.search(r"[-+*/<>?&|^~!%]|\$\w+|CFG|\w\(|'\{", value):
                tag = 'control' if one_bit(m.group(1), m.group(3)) else 'datapath'
                table = value.strip() == "'{"
        elif SKIP.match(code):
            pass
        elif COND.match(code):
            tag = 'control'
        elif code.startswith('return'):
            head = [l for l in lines[:i] if l.strip().startswith('function')][-1]
            one = re.search(r'function automatic logic\s+\w+\s*\(', head)
            tag = 'control' if one else 'datapath'
        elif code.startswith('.'):
            m = re.match(r'^\.\w+\s*\(\s*([^)\s]+)', code)
            if m:
                bit = m.group(1).startswith("1'") or types.get(m.group(1), ('', False))[1]
                tag = 'control' if bit else 'datapath'
        else:
            m = LHS.match(re.sub(r'^else\s+', '', code))
            if m:
                kind, bit = types.get(m.group(1), ('', False))
                sel = m.group(2)
                if sel.startswith('.'):
                    bit = fields.get(kind, {}).get(re.match(r'\.(\w+)', sel).group(1), False)
                elif sel.startswith('[') and ':' in sel:
                    bit = False
                tag = 'control' if bit else 'datapath'
        opening = table and code.startswith('localparam')
        if tag and not opening:
            print(f'{path}:{i + 1} {tag}')
        # A statement that does not end on its line carries its tag to the next ones.
        ends = re.search(r'(;|\bbegin|,)$', code) or (COND.match(code) and code.endswith(')'))
        if tag and not cont and (opening or not ends):
            cont = tag
PY
