#!/usr/bin/env bash
# Draws one-line faults in the given RTL files and appends them to mutants.tsv.
# Usage: draw.sh COUNT SEED FILE...   Half of the rows come from control lines. Lines that
# only load a constant (mostly reset values) are left out.
set -euo pipefail
count=$1
seed=$2
shift 2
table=$(dirname "$0")/mutants.tsv
[ -f "$table" ] || printf 'id\tfile\tline\tkind\told\tnew\ttest\n' > "$table"

# operators, tried in a shuffled order on each drawn line
ops=('s/ == / != /' 's/ != / == /' 's/ && / || /' 's/ || / \&\& /' 's/ < / >= /' 's/ >= / < /'
  's/ <= \(.*\);$/ <= ~(\1);/' "s/1'b1/1'b0/" "s/1'b0/1'b1/" 's/ + / - /' 's/ - / + /' 's/ | / \& /'
  's/ & / | /' 's/if (\(.*\)) begin/if (!(\1)) begin/')

candidates=$(mktemp)
for f in "$@"; do
  awk -v f="$f" '
    /ASSERTIONS/ { stop = 1 }
    stop || /^\s*\/\// || /^\s*$/ || /(input|output|logic|localparam|parameter|typedef|import|module|end|begin\s*$)/ { next }
    /<?= *(\047[01]|[0-9]+\047[bdh][0-9a-fA-F_]+|[A-Z][A-Z0-9_]*) *;/ { next }
    { kind = ($0 ~ /(if \(|case|state|valid|ready|busy|free|last|start|_q <=)/) ? "control" : "data"; print f "\t" NR "\t" kind }
  ' "$f"
done > "$candidates"

random_source() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt </dev/zero 2>/dev/null; }

half=$(( count / 2 ))
for kind in control data; do
  want=$half
  [ "$kind" = data ] && want=$(( count - half ))
  grep -P "\t$kind\$" "$candidates" | shuf --random-source=<(random_source) | while IFS=$'\t' read -r f n k; do
    [ "$want" -gt 0 ] || break
    old=$(sed -n "${n}p" "$f")
    [ "$(grep -cxF -- "$old" "$f")" -eq 1 ] || continue
    for op in $(printf '%s\n' "${!ops[@]}" | shuf --random-source=<(random_source)); do
      new=$(printf '%s\n' "$old" | sed "${ops[$op]}")
      if [ "$new" != "$old" ]; then
        # after the highest number, since rows whose line is gone leave the table
        next=$(( $(tail -n +2 "$table" | cut -f1 | tr -d M | sed 's/^0*//' | sort -n | tail -1) + 1 ))
        case $(basename "$f" .sv) in
          wt_disp* | wt_eq) test=unit_wt_dispeq ;;
          wt_scan*) test=scan ;;
          wt_csr* | wt_cdc*) test=unit_wt_csr ;;
          wt_dma*) test=unit_wt_dma ;;
          *) test=unit_$(basename "$f" .sv | sed 's/^\(wt_[a-z]*\).*/\1/') ;;
        esac
        printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$f" "$n" "$k" "$old" "$new" "$test" >> "$table"
        want=$(( want - 1 ))
        break
      fi
    done
  done
done
rm -f "$candidates"
