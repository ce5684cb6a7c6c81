#!/usr/bin/env python3
# ==============================================================================
# draw.py
# Draws the mutant lines and writes their table
# ==============================================================================

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join('dv', 'mutants', 'mutants.tsv')

SEED = 'arkabutla-bpu mutants'
DRAW_SIZE = {'control': 15, 'data': 15}

COLUMNS = ['id', 'unit', 'file', 'line', 'class', 'operator', 'old', 'new', 'test', 'status']

# Catching test of each unit, `top` where only the top-level test reaches it
UNIT_TESTS = {
    'lib': 'test-lib',
    'bfn': 'test-bfn',
    'train': 'test-train',
    'hist': 'test-hist',
    'ctl': 'test-ctl',
    'ftq': 'test-ftq',
    'sc': 'test-sc',
}

# Units without a testbench of their own run a cut top-level test
TOP_TEST = 'top:quicksort.LOOP'

HEADER = """\
# Mutant table of the unit RTL, written by dv/mutants/draw.py.
# Every row is a deliberate test bug. It is applied by dv/mutants/run.py to a
# copy of the RTL in the build folder, never to the design itself.
# Columns are tab separated. Old and new text are the line without its indent.
# The test column names a unit test target, or top: and the top-level tests
# that run cut short for the row. Status is pending, killed, survived,
# no-build, gone, timeout, or waived followed by its reason.
"""

# Names whose parts mark a control signal
CONTROL_WORDS = {
    'valid', 'vld', 'ready', 'rdy', 'en', 'enable', 'we', 'wen', 'ren', 'req', 'ack',
    'stall', 'flush', 'hit', 'miss', 'busy', 'full', 'empty', 'state', 'sel', 'grant',
    'kill', 'start', 'done', 'fire', 'push', 'pop', 'hold', 'cnt', 'count', 'ptr',
    'head', 'tail', 'mode', 'match', 'pend', 'pending', 'drain', 'overflow', 'collide',
    'rst', 'reset', 'clk',
}

COMPARE_OPS = {'==', '!=', '===', '!==', '<', '>', '<=', '>='}
LOGIC_OPS = {'&&', '||', '!'}
OPERATORS = ['eq-ne', 'cmp-swap', 'ternary-swap', 'and-or', 'drop-term', 'const-off',
             'invert-cond', 'stuck']

DECL_WORDS = {'input', 'output', 'inout', 'wire', 'reg', 'integer', 'genvar', 'localparam',
              'parameter', 'real', 'time', 'tri', 'supply0', 'supply1', 'event'}
SKIP_WORDS = {'endmodule', 'end', 'begin', 'endcase', 'generate', 'endgenerate',
              'endfunction', 'endtask', 'else', 'default', 'initial'}

# =============================================================================
# Tokens
# =============================================================================

TOKEN_RE = re.compile(r"""
    (?P<space>\s+)
  | (?P<lcomment>//[^\n]*)
  | (?P<bcomment>/\*.*?\*/)
  | (?P<directive>`(?:ifdef|ifndef|elsif|else|endif|include|define|undef|timescale
                     |default_nettype|resetall)\b[^\n]*)
  | (?P<string>"(?:[^"\\\n]|\\.)*")
  | (?P<number>(?:\d[\d_]*\s*)?'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*(?:\.\d+)?)
  | (?P<ident>`?[A-Za-z_][A-Za-z0-9_$]*|\$[A-Za-z_][A-Za-z0-9_$]*|\\\S+)
  | (?P<op>===|!==|<<<|>>>|==|!=|<=|>=|&&|\|\||<<|>>|\*\*|~&|~\||~\^|\^~|\+:|-:|->
         |[-+*/%!~&|^<>=?:;,.\#@(){}\[\]])
""", re.S | re.X)


class Token:
    __slots__ = ('kind', 'text', 'line', 'col', 'protected')

    def __init__(self, kind, text, line, col):
        self.kind = kind
        self.text = text
        self.line = line
        self.col = col
        self.protected = False

    def __repr__(self):
        return '%s@%d:%d' % (self.text, self.line, self.col)


def tokenize(text, path):
    tokens = []
    line = 1
    line_start = 0
    pos = 0
    skip_stack = []
    while pos < len(text):
        match = TOKEN_RE.match(text, pos)
        if not match:
            sys.exit('draw.py: %s:%d: unparsed text %r' % (path, line, text[pos:pos + 20]))
        kind = match.lastgroup
        value = match.group()
        if kind == 'directive':
            word = value.split()[0]
            # Text under an `ifdef is built only for the cell library, so it is left out
            if word in ('`ifdef', '`ifndef'):
                skip_stack.append(True)
            elif word in ('`else', '`elsif'):
                if skip_stack:
                    skip_stack[-1] = False
            elif word == '`endif':
                if skip_stack:
                    skip_stack.pop()
        elif kind not in ('space', 'lcomment', 'bcomment') and not any(skip_stack):
            tokens.append(Token(kind, value, line, pos - line_start))
        newlines = value.count('\n')
        if newlines:
            line += newlines
            line_start = pos + value.rindex('\n') + 1
        pos = match.end()
    return tokens


# =============================================================================
# Statements
# =============================================================================

class Statement:
    def __init__(self, kind, lhs, expr, lines):
        self.kind = kind
        self.lhs = lhs
        self.expr = expr
        self.lines = lines


def find_close(tokens, start):
    depth = 0
    for index in range(start, len(tokens)):
        text = tokens[index].text
        if text in ('(', '[', '{'):
            depth += 1
        elif text in (')', ']', '}'):
            depth -= 1
            if depth == 0:
                return index
    raise ValueError('unbalanced bracket at line %d' % tokens[start].line)


def find_semicolon(tokens, start):
    depth = 0
    for index in range(start, len(tokens)):
        text = tokens[index].text
        if text in ('(', '[', '{'):
            depth += 1
        elif text in (')', ']', '}'):
            depth -= 1
        elif text == ';' and depth == 0:
            return index
    raise ValueError('missing semicolon after line %d' % tokens[start].line)


def top_level_index(tokens, start, end, wanted):
    depth = 0
    for index in range(start, end):
        text = tokens[index].text
        if depth == 0 and text in wanted:
            return index
        if text in ('(', '[', '{'):
            depth += 1
        elif text in (')', ']', '}'):
            depth -= 1
        elif depth == 0 and text in wanted:
            return index
    return -1


def parse_declaration(tokens, start, end, declarations):
    # Packed range, then names with optional unpacked range and initializer
    index = start
    word = tokens[index].text
    index += 1
    packed = None
    while index < end and tokens[index].text in ('wire', 'reg', 'signed', 'integer', 'tri'):
        index += 1
    if index < end and tokens[index].text == '[':
        close = find_close(tokens, index)
        packed = tokens[index + 1:close]
        index = close + 1
    names = []
    while index < end:
        token = tokens[index]
        if token.kind == 'ident':
            unpacked = None
            following = index + 1
            if following < end and tokens[following].text == '[':
                close = find_close(tokens, following)
                unpacked = tokens[following + 1:close]
                following = close + 1
            names.append((token, unpacked))
            if following < end and tokens[following].text == '=':
                stop = top_level_index(tokens, following + 1, end, {','})
                stop = end if stop < 0 else stop
                names[-1] = (token, unpacked, following + 1, stop)
                following = stop
            index = following
        else:
            index += 1
    constant = word in ('localparam', 'parameter', 'genvar', 'integer')
    for entry in names:
        token = entry[0]
        declarations.setdefault(token.text, []).append(
            {'line': token.line, 'packed': packed, 'unpacked': entry[1], 'constant': constant,
             'integer': word in ('integer', 'genvar')})
    return names


def parse_ports(tokens, start, end, declarations):
    # ANSI port list, where a bare name takes the type of the port before it
    index = start + 2
    if tokens[index].text == '#':
        index = find_close(tokens, index + 1) + 1
    if tokens[index].text != '(':
        return
    close = find_close(tokens, index)
    index += 1
    packed = None
    while index < close:
        stop = top_level_index(tokens, index, close, {','})
        stop = close if stop < 0 else stop
        piece = tokens[index:stop]
        if piece and piece[0].text in ('input', 'output', 'inout'):
            packed = None
            for offset, token in enumerate(piece):
                if token.text == '[':
                    packed = piece[offset + 1:find_close(piece, offset)]
                    break
        if piece and piece[-1].kind == 'ident':
            declarations.setdefault(piece[-1].text, []).append(
                {'line': piece[-1].line, 'packed': packed, 'unpacked': None,
                 'constant': False, 'integer': False})
        index = stop + 1


def parse_statements(tokens):
    statements = []
    declarations = {}
    case_depths = []
    begin_depth = 0
    index = 0
    count = len(tokens)

    def add(kind, lhs, expr):
        lines = sorted({token.line for token in expr})
        statements.append(Statement(kind, lhs, expr, lines))

    while index < count:
        token = tokens[index]
        text = token.text

        if text == 'module':
            end = find_semicolon(tokens, index)
            parse_ports(tokens, index, end, declarations)
            index = end + 1
            continue

        # Constant functions size the generate loops, so they are left out
        if text == 'function' or text == 'task':
            header = find_semicolon(tokens, index)
            if text == 'task' or tokens[index + 1].text == 'integer':
                while tokens[index].text not in ('endfunction', 'endtask'):
                    index += 1
                index += 1
            else:
                index = header + 1
            continue

        if text in DECL_WORDS:
            end = find_semicolon(tokens, index)
            names = parse_declaration(tokens, index, end, declarations)
            if text in ('wire', 'reg'):
                for entry in names:
                    if len(entry) == 4:
                        add('assign', entry[0].text, tokens[entry[2]:entry[3]])
            index = end + 1
            continue

        if text == 'begin':
            begin_depth += 1
            index += 1
            if index + 1 < count and tokens[index].text == ':':
                index += 2
            continue

        if text == 'end':
            begin_depth -= 1
            index += 1
            continue

        if text in ('endcase',):
            case_depths.pop()
            index += 1
            continue

        if text == 'default':
            index += 1
            if index < count and tokens[index].text == ':':
                index += 1
            continue

        if text in SKIP_WORDS:
            index += 1
            continue

        if text == 'always':
            index += 1
            if tokens[index].text == '@':
                index += 1
                if tokens[index].text == '(':
                    index = find_close(tokens, index) + 1
                else:
                    index += 1
            continue

        if text == 'for':
            index = find_close(tokens, index + 1) + 1
            continue

        if text == 'if':
            close = find_close(tokens, index + 1)
            add('cond', None, tokens[index + 2:close])
            statements[-1].paren = (tokens[index + 1], tokens[close])
            index = close + 1
            continue

        if text in ('case', 'casez', 'casex'):
            close = find_close(tokens, index + 1)
            add('case-select', None, tokens[index + 2:close])
            case_depths.append(begin_depth)
            index = close + 1
            continue

        if text == 'assign':
            end = find_semicolon(tokens, index)
            equal = top_level_index(tokens, index + 1, end, {'='})
            lhs = ' '.join(t.text for t in tokens[index + 1:equal])
            add('assign', lhs, tokens[equal + 1:end])
            index = end + 1
            continue

        if token.kind == 'ident' and text.startswith('$'):
            index = find_semicolon(tokens, index) + 1
            continue

        # Case item labels
        if case_depths and case_depths[-1] == begin_depth:
            end = find_semicolon(tokens, index)
            colon = top_level_index(tokens, index, end, {':'})
            equal = top_level_index(tokens, index, end, {'=', '<='})
            if colon >= 0 and (equal < 0 or colon < equal):
                add('case-label', None, tokens[index:colon])
                index = colon + 1
                continue

        # Module instance
        if (token.kind == 'ident' and index + 1 < count
                and (tokens[index + 1].kind == 'ident' or tokens[index + 1].text == '#')):
            index = find_semicolon(tokens, index) + 1
            continue

        if text == ';':
            index += 1
            continue

        # Procedural assignment
        end = find_semicolon(tokens, index)
        equal = top_level_index(tokens, index, end, {'=', '<='})
        if equal < 0:
            raise ValueError('unknown statement at line %d' % token.line)
        lhs = ' '.join(t.text for t in tokens[index:equal])
        add('assign', lhs, tokens[equal + 1:end])
        index = end + 1

    return statements, declarations


# =============================================================================
# Fault operators
# =============================================================================

OPERAND_END = ('ident', 'number')


def operand_end(token):
    return token.kind in OPERAND_END or token.text in (')', ']', '}')


def mark_protected(expr):
    # Indices, part selects and replication counts keep their widths
    depth = 0
    for index, token in enumerate(expr):
        if token.text == '[':
            depth += 1
        token.protected = depth > 0
        if token.text == ']':
            depth -= 1
    for index, token in enumerate(expr):
        if token.text == '{':
            try:
                close = find_close(expr, index)
            except ValueError:
                continue
            inner = top_level_index(expr, index + 1, close, {'{'})
            comma = top_level_index(expr, index + 1, close, {','})
            if inner > index + 1 and (comma < 0 or inner < comma):
                for count_token in expr[index + 1:inner]:
                    count_token.protected = True


def primary_back(expr, end):
    # Start index of the primary that ends at end
    index = end
    while index >= 0:
        text = expr[index].text
        if text in (')', ']', '}'):
            depth = 0
            while index >= 0:
                if expr[index].text in (')', ']', '}'):
                    depth += 1
                elif expr[index].text in ('(', '[', '{'):
                    depth -= 1
                    if depth == 0:
                        break
                index -= 1
            if index < 0:
                return -1
            if text == ']' or text == ')':
                if index > 0 and (expr[index - 1].kind == 'ident' or expr[index - 1].text == ']'):
                    index -= 1
                    continue
            return index
        if expr[index].kind in OPERAND_END:
            return index
        return -1
    return -1


def primary_forward(expr, start):
    # End index of the primary that starts at start
    if start >= len(expr):
        return -1
    token = expr[start]
    if token.text in ('(', '{'):
        try:
            return find_close(expr, start)
        except ValueError:
            return -1
    if token.kind not in OPERAND_END:
        return -1
    index = start
    while index + 1 < len(expr) and expr[index + 1].text in ('[', '('):
        try:
            index = find_close(expr, index + 1)
        except ValueError:
            return -1
    return index


def same_line(expr, first, last, line):
    return all(token.line == line for token in expr[first:last + 1])


def edit(line_text, pieces):
    # pieces are (column, old length, new text) on one line
    for column, length, new in sorted(pieces, key=lambda piece: -piece[0]):
        line_text = line_text[:column] + new + line_text[column + length:]
    return line_text


def op_eq_ne(expr, line, line_text, context):
    swap = {'==': '!=', '!=': '==', '===': '!==', '!==': '==='}
    for token in expr:
        if token.line == line and not token.protected and token.text in swap:
            return edit(line_text, [(token.col, len(token.text), swap[token.text])])
    return None


def op_cmp_swap(expr, line, line_text, context):
    before_ok = {'(', '&&', '||', '?', ':', ',', '&', '|', '^'}
    after_ok = {')', '&&', '||', '?', ':', ';', ',', '&', '|', '^', '==', '!='}
    for index, token in enumerate(expr):
        if token.line != line or token.protected or token.text not in ('<', '>', '<=', '>='):
            continue
        left = primary_back(expr, index - 1)
        right = primary_forward(expr, index + 1)
        if left < 0 or right < 0:
            continue
        if left > 0 and expr[left - 1].text not in before_ok:
            continue
        if right + 1 < len(expr) and expr[right + 1].text not in after_ok:
            continue
        if not same_line(expr, left, right, line):
            continue
        left_text = line_text[expr[left].col:expr[index - 1].col + len(expr[index - 1].text)]
        right_text = line_text[expr[index + 1].col:expr[right].col + len(expr[right].text)]
        start = expr[left].col
        stop = expr[right].col + len(expr[right].text)
        middle = line_text[expr[index - 1].col + len(expr[index - 1].text):expr[index + 1].col]
        return edit(line_text, [(start, stop - start, right_text + middle + left_text)])
    return None


def op_ternary_swap(expr, line, line_text, context):
    for index, token in enumerate(expr):
        if token.line != line or token.protected or token.text != '?':
            continue
        depth = 0
        nested = 0
        colon = -1
        for scan in range(index + 1, len(expr)):
            text = expr[scan].text
            if text in ('(', '[', '{'):
                depth += 1
            elif text in (')', ']', '}'):
                depth -= 1
            elif depth == 0 and text == '?':
                nested += 1
            elif depth == 0 and text == ':':
                if nested == 0:
                    colon = scan
                    break
                nested -= 1
            if depth < 0:
                break
        if colon < 0:
            continue
        depth = 0
        nested = 0
        stop = len(expr) - 1
        for scan in range(colon + 1, len(expr)):
            text = expr[scan].text
            if text in ('(', '[', '{'):
                depth += 1
            elif text in (')', ']', '}'):
                depth -= 1
                if depth < 0:
                    stop = scan - 1
                    break
            elif depth == 0 and text == ',':
                stop = scan - 1
                break
            elif depth == 0 and text == '?':
                nested += 1
            elif depth == 0 and text == ':':
                if nested == 0:
                    stop = scan - 1
                    break
                nested -= 1
        if colon == index + 1 or stop <= colon:
            continue
        if not same_line(expr, index, stop, line):
            continue
        true_text = line_text[expr[index + 1].col:expr[colon - 1].col + len(expr[colon - 1].text)]
        false_text = line_text[expr[colon + 1].col:expr[stop].col + len(expr[stop].text)]
        if any(expr[scan].text == '?' for scan in range(colon + 1, stop + 1)):
            false_text = '(' + false_text + ')'
        if any(expr[scan].text == '?' for scan in range(index + 1, colon)):
            true_text = '(' + true_text + ')'
        start = expr[index + 1].col
        end = expr[stop].col + len(expr[stop].text)
        return edit(line_text, [(start, end - start, false_text + ' : ' + true_text)])
    return None


def op_and_or(expr, line, line_text, context):
    swap = {'&&': '||', '||': '&&', '&': '|', '|': '&'}
    for index, token in enumerate(expr):
        if token.line != line or token.protected or token.text not in swap:
            continue
        if token.text in ('&', '|') and (index == 0 or not operand_end(expr[index - 1])):
            continue
        return edit(line_text, [(token.col, len(token.text), swap[token.text])])
    return None


def op_drop_term(expr, line, line_text, context):
    stops = {';', ')', '}', ']', ',', ':', '?', '|', '||', '&&', '+', '-', '^', '&',
             '==', '!=', '<', '>', '<=', '>='}
    for index, token in enumerate(expr):
        if token.line != line or token.protected or token.text not in ('+', '-', '^'):
            continue
        if index == 0 or not operand_end(expr[index - 1]):
            continue
        right = primary_forward(expr, index + 1)
        if right < 0 or not same_line(expr, index, right, line):
            continue
        following = expr[right + 1].text if right + 1 < len(expr) else ';'
        if following not in stops:
            continue
        if token.text != '^' and following == '^':
            continue
        if token.text == '^' and following in ('+', '-', '&'):
            continue
        if expr[index - 1].line == line:
            start = expr[index - 1].col + len(expr[index - 1].text)
        else:
            start = token.col
        end = expr[right].col + len(expr[right].text)
        return edit(line_text, [(start, end - start, '')])
    return None


def bump_number(text):
    match = re.fullmatch(r"(\d[\d_]*)?\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if match:
        size = int(match.group(1).replace('_', '')) if match.group(1) else 32
        base = {'b': 2, 'o': 8, 'd': 10, 'h': 16}[match.group(3).lower()]
        value = int(match.group(4).replace('_', ''), base)
        limit = 1 << size
        value = value + 1 if value + 1 < limit else value - 1
        digits = {2: 'b', 8: 'o', 10: 'd', 16: 'x'}[base]
        body = format(value, digits)
        if base == 2:
            body = body.zfill(len(match.group(4).replace('_', '')))
        return '%s\'%s%s%s' % (match.group(1) or '', match.group(2), match.group(3), body)
    match = re.fullmatch(r"'([01])", text)
    if match:
        return "'0" if match.group(1) == '1' else "'1"
    match = re.fullmatch(r'\d[\d_]*', text)
    if match:
        return str(int(text.replace('_', '')) + 1)
    return None


def op_const_off(expr, line, line_text, context):
    for token in expr:
        if token.line != line or token.protected or token.kind != 'number':
            continue
        new = bump_number(token.text)
        if new is not None:
            return edit(line_text, [(token.col, len(token.text), new)])
    return None


def op_invert_cond(expr, line, line_text, context):
    statement = context['statement']
    if statement.kind != 'cond' or not expr:
        return None
    opening, closing = statement.paren
    if opening.line != line or closing.line != line:
        return None
    inner = line_text[opening.col + 1:closing.col].strip()
    if inner.startswith('!') and primary_forward(expr, 1) == len(expr) - 1:
        new = inner[1:].strip()
    elif primary_forward(expr, 0) == len(expr) - 1:
        new = '!' + inner
    else:
        new = '!(' + inner + ')'
    return edit(line_text, [(opening.col + 1, closing.col - opening.col - 1, new)])


def range_width(bounds):
    colon = top_level_index(bounds, 0, len(bounds), {':'})
    if colon < 0:
        return None
    high = ' '.join(t.text for t in bounds[:colon])
    low = ' '.join(t.text for t in bounds[colon + 1:])
    if re.fullmatch(r'\d+', high) and re.fullmatch(r'\d+', low):
        return str(abs(int(high) - int(low)) + 1)
    if low == '0':
        match = re.fullmatch(r'(.+?) - 1', high)
        return match.group(1) if match else '%s + 1' % high
    return '(%s) - (%s) + 1' % (high, low)


def select_width(selects, declaration):
    # Width of a signal after its selects, None where it can't be told
    pending = list(selects)
    if declaration['unpacked'] is not None:
        if not pending:
            return None
        pending.pop(0)
    if not pending:
        if declaration['packed'] is None:
            return '1'
        return range_width(declaration['packed'])
    if len(pending) > 1:
        return None
    bounds = pending[0]
    for marker in ('+:', '-:'):
        split = top_level_index(bounds, 0, len(bounds), {marker})
        if split >= 0:
            return ' '.join(t.text for t in bounds[split + 1:])
    if top_level_index(bounds, 0, len(bounds), {':'}) >= 0:
        return range_width(bounds)
    return '1'


def constant_of(width, value):
    if width == '1':
        return "1'b%d" % value
    if re.fullmatch(r'\d+', width):
        return "{%s{1'b%d}}" % (width, value)
    return "{(%s){1'b%d}}" % (width, value)


def op_stuck(expr, line, line_text, context):
    declarations = context['declarations']
    value = 1 if context['class'] == 'control' else 0
    for index, token in enumerate(expr):
        if token.line != line or token.protected or token.kind != 'ident':
            continue
        if index + 1 < len(expr) and expr[index + 1].text == '(':
            continue
        entries = [entry for entry in declarations.get(token.text, [])
                   if not entry['constant'] and entry['line'] <= line]
        if not entries:
            continue
        declaration = entries[-1]
        end = primary_forward(expr, index)
        if end < 0 or not same_line(expr, index, end, line):
            continue
        selects = []
        scan = index + 1
        while scan <= end:
            close = find_close(expr, scan)
            selects.append(expr[scan + 1:close])
            scan = close + 1
        width = select_width(selects, declaration)
        if width is None:
            continue
        start = token.col
        stop = expr[end].col + len(expr[end].text)
        return edit(line_text, [(start, stop - start, constant_of(width, value))])
    return None


OPERATOR_FUNCTIONS = {
    'eq-ne': op_eq_ne,
    'cmp-swap': op_cmp_swap,
    'ternary-swap': op_ternary_swap,
    'and-or': op_and_or,
    'drop-term': op_drop_term,
    'const-off': op_const_off,
    'invert-cond': op_invert_cond,
    'stuck': op_stuck,
}


# =============================================================================
# Candidate lines
# =============================================================================

def is_reset_condition(statement):
    words = [token.text for token in statement.expr]
    return statement.kind == 'cond' and (
        (len(words) == 2 and words[0] == '!' and 'rst' in words[1])
        or (len(words) == 1 and 'rst' in words[0]))


def classify(statement, declarations):
    if statement.kind in ('cond', 'case-select', 'case-label'):
        return 'control'
    base = re.split(r'[\s\[{]', statement.lhs.strip('{ '))[0]
    if CONTROL_WORDS & {part.rstrip('0123456789') for part in base.lower().split('_')}:
        return 'control'
    texts = {token.text for token in statement.expr}
    if texts & (COMPARE_OPS | LOGIC_OPS):
        return 'control'
    return 'data'


def has_signal(statement, declarations):
    for token in statement.expr:
        if token.kind == 'ident':
            for entry in declarations.get(token.text, []):
                if not entry['constant']:
                    return True
    return False


def unit_of(path):
    name = os.path.basename(path)
    if path.startswith(os.path.join('rtl', 'lib') + os.sep):
        return 'lib'
    return name[len('akb_'):-len('.v')].split('_')[0]


def rtl_files():
    files = []
    for name in sorted(os.listdir(os.path.join(ROOT, 'rtl'))):
        if name.startswith('akb_') and name.endswith('.v') and name != 'akb_top.v':
            files.append(os.path.join('rtl', name))
    for name in sorted(os.listdir(os.path.join(ROOT, 'rtl', 'lib'))):
        if name.endswith('.v'):
            files.append(os.path.join('rtl', 'lib', name))
    return files


def candidates_of(path):
    with open(os.path.join(ROOT, path)) as handle:
        text = handle.read()
    lines = text.split('\n')
    tokens = tokenize(text, path)
    try:
        statements, declarations = parse_statements(tokens)
    except ValueError as error:
        sys.exit('draw.py: %s: %s' % (path, error))

    by_line = {}
    for statement in statements:
        if is_reset_condition(statement):
            continue
        if statement.kind != 'assign' and not has_signal(statement, declarations):
            continue
        mark_protected(statement.expr)
        for line in statement.lines:
            by_line.setdefault(line, []).append(statement)

    found = []
    for line in sorted(by_line):
        line_text = lines[line - 1]
        if '\t' in line_text:
            sys.exit('draw.py: %s:%d: tab in line' % (path, line))
        group = by_line[line]
        line_class = 'control' if any(classify(s, declarations) == 'control'
                                      for s in group) else 'data'
        chosen = None
        for operator in OPERATORS:
            for statement in group:
                context = {'statement': statement, 'declarations': declarations,
                           'class': line_class}
                new = OPERATOR_FUNCTIONS[operator](statement.expr, line, line_text, context)
                if new is not None and new != line_text:
                    chosen = (operator, new)
                    break
            if chosen:
                break
        if chosen:
            found.append({'file': path, 'line': line, 'class': line_class,
                          'operator': chosen[0], 'old': line_text.strip(),
                          'new': chosen[1].strip()})
    return found


# =============================================================================
# Draw
# =============================================================================

def changed_lines(commit):
    # New side of every hunk of the RTL against the commit, as file:line keys
    result = subprocess.run(['git', 'diff', '-U0', '--no-color', commit, '--', 'rtl'],
                            capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit('draw.py: git diff against %s failed: %s' % (commit, result.stderr.strip()))
    keys = set()
    path = None
    for text in result.stdout.split('\n'):
        if text.startswith('+++ '):
            path = text[len('+++ b/'):] if text.startswith('+++ b/') else None
            continue
        match = re.match(r'^@@ -\d+(?:,\d+)? \+(\d+)(?:,(\d+))? @@', text)
        if match and path:
            first = int(match.group(1))
            count = int(match.group(2)) if match.group(2) is not None else 1
            keys.update('%s:%d' % (path, line) for line in range(first, first + count))
    return keys


def random_source(directory):
    # SHA-256 in counter mode gives shuf the same bytes on every machine
    path = os.path.join(directory, 'random-source')
    with open(path, 'wb') as handle:
        for counter in range(1 << 15):
            handle.write(hashlib.sha256(('%s %d' % (SEED, counter)).encode()).digest())
    return path


def shuffle(keys, directory):
    source = random_source(directory)
    result = subprocess.run(['shuf', '--random-source=' + source],
                            input='\n'.join(keys) + '\n', capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def shares(unit_lines, total):
    # Largest remainder on the line counts of the units
    grand = sum(unit_lines.values())
    exact = {unit: total * count / grand for unit, count in unit_lines.items()}
    share = {unit: int(value) for unit, value in exact.items()}
    order = sorted(exact, key=lambda unit: (-(exact[unit] - share[unit]), unit))
    for unit in order[:total - sum(share.values())]:
        share[unit] += 1
    return share


def quotas(unit_lines):
    share = shares(unit_lines, sum(DRAW_SIZE.values()))
    quota = {}
    extra = 'control'
    for unit in sorted(share):
        quota[(unit, 'control')] = share[unit] // 2
        quota[(unit, 'data')] = share[unit] // 2
        if share[unit] % 2:
            quota[(unit, extra)] += 1
            extra = 'data' if extra == 'control' else 'control'
    return quota


def read_table(path):
    rows = []
    with open(path) as handle:
        for text in handle:
            text = text.rstrip('\n')
            if text.startswith('#') and text + '\n' not in HEADER:
                NOTES.append(text)
            if not text or text.startswith('#'):
                continue
            fields = text.split('\t')
            if fields == COLUMNS:
                continue
            if len(fields) != len(COLUMNS):
                sys.exit('draw.py: bad table row: %s' % text)
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


# Comment lines of the table other than the header, kept as they are
NOTES = []


def write_table(path, rows):
    with open(path, 'w') as handle:
        handle.write(HEADER)
        for text in NOTES:
            handle.write(text + '\n')
        handle.write('\t'.join(COLUMNS) + '\n')
        for row in rows:
            handle.write('\t'.join(str(row[column]) for column in COLUMNS) + '\n')


def main():
    parser = argparse.ArgumentParser(description='Draw mutant lines of the unit RTL.')
    parser.add_argument('--list', action='store_true',
                        help='print every candidate line and its fault, and write nothing')
    parser.add_argument('--add', action='append', default=[], metavar='UNIT:CLASS:COUNT',
                        help='append rows to an existing table')
    parser.add_argument('--since', metavar='COMMIT',
                        help='draw only lines added or changed since this commit')
    args = parser.parse_args()

    os.chdir(ROOT)
    files = rtl_files()
    candidates = []
    unit_lines = {}
    for path in files:
        with open(path) as handle:
            unit_lines[unit_of(path)] = unit_lines.get(unit_of(path), 0) + \
                handle.read().count('\n')
        candidates.extend(candidates_of(path))
    if args.since:
        changed = changed_lines(args.since)
        candidates = [found for found in candidates
                      if '%s:%d' % (found['file'], found['line']) in changed]

    if args.list:
        for found in candidates:
            print('%s:%d\t%s\t%s\t%s\t%s' % (found['file'], found['line'], found['class'],
                                           found['operator'], found['old'], found['new']))
        return 0

    exists = os.path.exists(TABLE)
    if exists and not args.add:
        print('draw.py: %s exists; later draws only add rows (--add)' % TABLE)
        return 0
    if args.add and not exists:
        sys.exit('draw.py: --add needs an existing table')
    if args.since and not args.add:
        sys.exit('draw.py: --since draws only with --add')

    rows = read_table(TABLE) if exists else []
    taken = {(row['file'], row['old']) for row in rows}
    if args.add:
        quota = {}
        for request in args.add:
            unit, line_class, count = request.split(':')
            quota[(unit, line_class)] = quota.get((unit, line_class), 0) + int(count)
    else:
        quota = quotas(unit_lines)

    by_key = {'%s:%d' % (found['file'], found['line']): found for found in candidates}
    with tempfile.TemporaryDirectory() as directory:
        order = shuffle(sorted(by_key), directory)

    next_id = 1 + max([int(row['id'][1:]) for row in rows] or [0])
    drawn = []
    for key in order:
        found = by_key[key]
        slot = (unit_of(found['file']), found['class'])
        if quota.get(slot, 0) <= 0 or (found['file'], found['old']) in taken:
            continue
        quota[slot] -= 1
        drawn.append(found)
    short = {slot: count for slot, count in quota.items() if count > 0}
    if short:
        sys.exit('draw.py: too few candidate lines for %s' % short)

    unit_order = sorted(unit_lines)
    drawn.sort(key=lambda found: (unit_order.index(unit_of(found['file'])), found['file'],
                                  found['line']))
    for found in drawn:
        unit = unit_of(found['file'])
        test = UNIT_TESTS.get(unit, TOP_TEST)
        rows.append({'id': 'M%02d' % next_id, 'unit': unit, 'file': found['file'],
                     'line': found['line'], 'class': found['class'],
                     'operator': found['operator'], 'old': found['old'], 'new': found['new'],
                     'test': test,
                     'status': 'pending'})
        next_id += 1

    write_table(TABLE, rows)
    print('draw.py: %d rows added, %d in %s' % (len(drawn), len(rows), TABLE))
    return 0


if __name__ == '__main__':
    sys.exit(main())
