#!/usr/bin/env python3
# Test runner for the reference model: selftest, gen, check, list.
import argparse
import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), 'model'))

import cases  # noqa: E402


def main(argv=None):
    ap = argparse.ArgumentParser(prog='run.py')
    sub = ap.add_subparsers(dest='cmd', required=True)
    sub.add_parser('selftest')
    p = sub.add_parser('gen')
    p.add_argument('case')
    p.add_argument('--config', required=True, choices=['linecard', 'minimal'])
    p.add_argument('--out')
    p = sub.add_parser('check')
    p.add_argument('case')
    p.add_argument('--config', required=True, choices=['linecard', 'minimal'])
    p.add_argument('--dir')
    p = sub.add_parser('list')
    p.add_argument('--config', required=True, choices=['linecard', 'minimal'])
    a = ap.parse_args(argv)

    if a.cmd == 'selftest':
        import selftest
        return selftest.main()
    if a.cmd == 'list':
        for name in cases.case_names():
            if a.config in cases.configs_of(cases.load_raw(name)):
                print(name)
        return 0
    if a.cmd == 'gen':
        import mdh_model
        out = a.out or os.path.join('build', a.config, a.case)
        try:
            mdh_model.generate(a.case, a.config, out)
        except cases.CaseError as e:
            print('gen %s (%s): %s' % (a.case, a.config, e), file=sys.stderr)
            return 2
        print('generated %s' % out)
        return 0
    if a.cmd == 'check':
        import mdh_check
        d = a.dir or os.path.join('build', a.config, a.case)
        if not os.path.exists(os.path.join(d, 'expect', 'check.json')):
            print('FAIL %s: no expect/ in %s (run gen first)' % (a.case, d))
            return 1
        ok, text = mdh_check.check(a.case, d)
        print('\n'.join(text))
        return 0 if ok else 1
    return 2


if __name__ == '__main__':
    sys.exit(main())
