# Sourced by the proof scripts of the mutant runs

# The sources and include folders of a file list, read from the copy's own root: expand ROOT FILE
expand() {
  local root=$1 file=$2 line
  while read -r line || [[ -n $line ]]; do
    line=${line%%//*}
    line=$(echo $line)
    case $line in
      "" | "#"*) ;;
      -f\ *) expand "$root" "${line#-f }" ;;
      +incdir+*)
        line=${line#+incdir+}
        echo "-I $root/${line%+}" ;;
      *) echo "$root/$line" ;;
    esac
  done <"$root/$file"
}
