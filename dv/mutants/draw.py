#!/usr/bin/env python3
"""Draw RTL lines with shuf and append one mutant per line to mutants.tsv."""
import argparse
import pathlib
import re
import subprocess

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = pathlib.Path(__file__).with_name('mutants.tsv')
UNITS = ['ingest', 'acq', 'demod', 'fsync', 'vit', 'rs', 'ctrl']

# Fixed operator list, tried in this order on the drawn line
OPERATORS = [
    (r'==', '!='),
    (r'!=', '=='),
    (r'&&', '||'),
    (r'\|\|', '&&'),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r'<=(?= *[^=])', '<'),
    (r'>=', '>'),
    (r'(?<![<>=!])<(?![<=])', '<='),
    (r'(?<![<>=-])>(?![>=])', '>='),
    (r'(?<=[\w)\]]) \+ ', ' - '),
    (r'(?<=[\w)\]]) - ', ' + '),
    (r'(?<!<)<<(?!<)', '>>'),
    (r'>>>', '>>'),
    (r'!(?=[\w(])', ''),
    (r' & ', ' | '),
    (r' \| ', ' & '),
    (r' \^ ', ' & '),
]

CONTROL = re.compile(r'\b(if|case|while|for)\b|(valid|ready|state|enable|start|done|busy|last|first|mode|'
                     r'request|grant|take|pop|push|full|empty|flush|wait|pending|select|phase)|'
                     r"1'b[01];")
ARITHMETIC = re.compile(r'(?<=[\w)\]]) [-+] |<<|>>| \^ ')
SKIP = re.compile(r'^\s*(//|module|endmodule|import|input|output|logic|localparam|parameter|'
                  r'typedef|end|begin|\)|\(|genvar|default|always|assign\s+\w+\s*=\s*\w+;$)')


def candidates():
    for unit in UNITS:
        for path in sorted((ROOT / 'rtl' / unit).glob('*.sv')):
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split('//')[0]
                if not code.strip() or SKIP.match(code) or '<=' not in code and '=' not in code \
                        and 'if' not in code:
                    continue
                if mutate(text) is None:
                    continue
                if 'rst_ni' in code:
                    continue
                if CONTROL.search(code):
                    kind = 'control'
                elif ARITHMETIC.search(code):
                    kind = 'data'
                else:
                    continue
                yield f'{unit}\t{path.relative_to(ROOT)}\t{number}\t{kind}'


def mutate(text):
    code, _, comment = text.partition('//')
    for pattern, replacement in OPERATORS:
        for match in re.finditer(pattern, code):
            # A <= outside parentheses is a nonblocking assignment, not a compare
            before = code[:match.start()]
            if pattern.startswith('<=') and before.count('(') <= before.count(')'):
                continue
            new = code[:match.start()] + replacement + code[match.end():]
            return new + ('//' + comment if comment else '')
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--count', type=int, default=30)
    parser.add_argument('--seed', default='spreadwing')
    args = parser.parse_args()

    pool = list(candidates())
    taken = set()
    rows = []
    if TABLE.exists():
        for line in TABLE.read_text().splitlines():
            if line.startswith('#') or line.startswith('id\t'):
                continue
            fields = line.split('\t')
            taken.add((fields[2], fields[3]))
            rows.append(line)
    next_id = len(rows) + 1

    drawn = []
    for kind in ('control', 'data'):
        lines = '\n'.join(c for c in pool if c.endswith(kind)) + '\n'
        random_source = f'<(yes {args.seed}-{next_id}-{kind})'
        shuffled = subprocess.run(['bash', '-c', f'shuf --random-source={random_source}'],
                                  input=lines, capture_output=True, text=True, check=True).stdout
        picked = 0
        for line in shuffled.splitlines():
            if picked >= args.count // 2:
                break
            unit, path, number, _ = line.split('\t')
            if (path, number) in taken:
                continue
            drawn.append((unit, path, number, kind))
            taken.add((path, number))
            picked += 1

    header = 'id\tunit\tfile\tline\tkind\told\tnew\ttest\tresult'
    for unit, path, number, kind in drawn:
        old = (ROOT / path).read_text().splitlines()[int(number) - 1]
        new = mutate(old)
        rows.append('\t'.join([f'M{next_id:02d}', unit, path, number, kind, old.strip(),
                               new.strip(), '', 'not run']))
        next_id += 1
    note = ('# Deliberate test bugs: one-line faults applied only to copies of the tree by run.sh, '
            'never to the design.')
    TABLE.write_text(note + '\n' + header + '\n' + '\n'.join(rows) + '\n')


if __name__ == '__main__':
    main()
