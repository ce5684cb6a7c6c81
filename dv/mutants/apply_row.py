#!/usr/bin/env python3
# ==============================================================================
# apply_row.py
# Write one mutant row's file to a copy
# ==============================================================================

import argparse
import sys

TABLE = 'dv/mutants/mutants.tsv'


def main():
    parser = argparse.ArgumentParser(description='Write the mutated file of one table row.')
    parser.add_argument('id', help='row id, for example M10')
    parser.add_argument('out', help='path of the mutated copy')
    args = parser.parse_args()

    rows = [line.rstrip('\n').split('\t') for line in open(TABLE)
            if line.startswith(args.id + '\t')]
    if len(rows) != 1:
        sys.exit('%s: row %s not found' % (TABLE, args.id))
    path, number, old, new = rows[0][2], int(rows[0][3]), rows[0][6], rows[0][7]

    # The line must still hold the old text, or the copy would test nothing
    # Runs of blanks are compared collapsed, as run.py compares them
    text = open(path).read().split('\n')
    line = text[number - 1] if 1 <= number <= len(text) else ''
    if ' '.join(line.split()) != ' '.join(old.split()):
        sys.exit('%s line %d no longer holds the old text of %s' % (path, number, args.id))
    text[number - 1] = line[:len(line) - len(line.lstrip())] + new
    with open(args.out, 'w') as out:
        out.write('\n'.join(text))


if __name__ == '__main__':
    main()
