// Warning options for slang on the shipped build, each with its reason

// Width casts in parameterized modules are needed for some parameter values and are the same type
// for others, so they stay.
-Wno-useless-cast

// Case statements keep a default arm even where the items cover every value, so that synthesis always
// sees a full case.
-Wno-case-redundant-default
