// Missed-target tags

package slr_tb_miss_pkg;

  // add a tag once, in the order first missed
  function automatic void add_tag(ref string tags[$], input string tag);
    foreach (tags[i]) begin
      if (tags[i] == tag) return;
    end
    tags.push_back(tag);
  endfunction

  // tags joined by commas, as TEST MISSED prints them
  function automatic string tag_list(input string tags[$]);
    string text = "";
    foreach (tags[i]) begin
      text = (i == 0) ? tags[i] : {text, ",", tags[i]};
    end
    return text;
  endfunction

endpackage
